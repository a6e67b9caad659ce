// Formal harness of the order builder with a small queue
module ut_burst_formal
  import ut_pkg::*;
  import ut_bld_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH   = 4,
    parameter int unsigned QUEUE_RESERVE = 1,
    parameter int unsigned RESULT_DEPTH  = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_dec_valid,
    input dec_t i_dec,
    input logic i_kill,
    input logic i_ord_ready
);

  localparam int unsigned PTR_W = $clog2(QUEUE_DEPTH);

  // Reset in the first cycle
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // Frame of the decisions now arriving. It is not reset, so frames after a
  // reset go on from any value.
  frame_id_t frame_r;

  always_ff @(posedge i_clk) begin
    if (i_rst_n && i_dec_valid && (i_dec.kind == DK_FRAME_END)) begin
      frame_r <= frame_r + 1'b1;
    end
  end

  // Builder
  logic ord_valid;
  logic [ORD_W-1:0] ord_data;
  logic ord_last;
  logic ord_abort;
  logic out_valid;
  bld_out_t out;
  logic sent_valid;
  logic [NUM_PAIRS-1:0] sent_pairs;
  logic [4:0] stat;
  stage_ev_t ev_order;
  stage_ev_t ev_beat;
  stage_ev_t ev_verdict;
  msg_tag_vec_t tag_held;

  ut_order_builder #(
      .QUEUE_DEPTH  (QUEUE_DEPTH),
      .QUEUE_RESERVE(QUEUE_RESERVE),
      .RESULT_DEPTH (RESULT_DEPTH)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_dec_valid (i_dec_valid),
      .i_dec       (i_dec),
      .i_kill      (i_kill),
      .o_ord_valid (ord_valid),
      .i_ord_ready (i_ord_ready),
      .o_ord_data  (ord_data),
      .o_ord_last  (ord_last),
      .o_ord_abort (ord_abort),
      .o_out_valid (out_valid),
      .o_out       (out),
      .o_sent_valid(sent_valid),
      .o_sent_pairs(sent_pairs),
      .o_stat      (stat),
      .o_ev_order  (ev_order),
      .o_ev_beat   (ev_beat),
      .o_ev_verdict(ev_verdict),
      .o_tag_held  (tag_held)
  );

  ut_burst_props #(
      .BASKET_FROM_ID(1'b1)
  ) u_props (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ord_valid   (ord_valid),
      .i_ord_ready   (i_ord_ready),
      .i_ord_data    (ord_data),
      .i_ord_last    (ord_last),
      .i_ord_abort   (ord_abort),
      .i_kill        (i_kill),
      .i_state       (u_dut.state_r),
      .i_flush       (u_dut.flush_r),
      .i_hold        (u_dut.hold_r),
      .i_leg_b       (u_dut.leg_b_r),
      .i_burst_frame (u_dut.burst_frame_r),
      .i_start       (u_dut.hold_load),
      .i_start_basket(u_dut.head.basket),
      .i_sent_valid  (sent_valid),
      .i_sent_pairs  (sent_pairs),
      .i_open_pairs  (u_dut.open_pairs_r),
      .i_sent_wait   (u_dut.sent_wait_r)
  );

  // Queued entries, oldest first
  bld_entry_t entry[QUEUE_DEPTH];
  logic [QUEUE_DEPTH-1:0] entry_valid;

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      entry[i] = u_dut.u_queue.mem_r[PTR_W'(u_dut.u_queue.rd_ptr_r+PTR_W'(i))];
      entry_valid[i] = (i < int'(u_dut.u_queue.count_r));
    end
  end

  // Lemmas on the queue. Only decisions and frame ends are queued, and a
  // decision is followed by its own frame's next entry, or by nothing while
  // its frame is still arriving. An open burst's frame is at the head, and in
  // B_RELEASE the head is a decision. We chain neighbours instead of counting
  // frame ends behind each entry, because the end of a frame with no accepted
  // decision is dropped on arrival and leaves a gap in the queued frame IDs.
  logic queue_ok;

  always_comb begin
    queue_ok = (32'(u_dut.u_queue.count_r) <= QUEUE_DEPTH) &&
        (u_dut.u_queue.wr_ptr_r == PTR_W'(u_dut.u_queue.rd_ptr_r + u_dut.u_queue.count_r)) &&
        ((u_dut.state_r != 2'd2) || (entry_valid[0] && (entry[0].kind == DK_DEC)));
    if (u_dut.state_r != 2'd0) begin
      if (entry_valid[0]) begin
        queue_ok &= (entry[0].trace.frame_id == u_dut.burst_frame_r);
      end else begin
        queue_ok &= (frame_r == u_dut.burst_frame_r) && u_dut.frame_group_r;
      end
    end
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (entry_valid[i] && (entry[i].kind != DK_DEC) && (entry[i].kind != DK_FRAME_END)) begin
        queue_ok = 1'b0;
      end
      if (entry_valid[i] && (entry[i].kind == DK_DEC)) begin
        queue_ok &= (entry[i].basket == entry[i].order_id[0]);
        if ((i + 1 < QUEUE_DEPTH) && entry_valid[(i+1)%QUEUE_DEPTH]) begin
          queue_ok &= (entry[(i+1)%QUEUE_DEPTH].trace.frame_id == entry[i].trace.frame_id);
        end else begin
          queue_ok &= (frame_r == entry[i].trace.frame_id) && u_dut.frame_group_r;
        end
      end
    end
  end

  e_queue_frames :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_ok);

  // Assumptions: the decision stream of risk
  always_comb begin
`ifdef START_ANY
    if (first_r) begin
      assume (i_rst_n && u_props.state_ok && queue_ok);
    end
`else
    if (first_r) begin
      assume (!i_rst_n);
    end
`endif
    if (!i_rst_n) begin
      assume (!i_dec_valid);
    end
    if (i_dec_valid) begin
      assume (i_dec.kind != DK_COMMIT + 2'd1);
      if (i_dec.kind != DK_COMMIT) begin
        assume (i_dec.trace.frame_id == frame_r);
      end
      // The properties tell a basket by its order ID
      if (i_dec.kind == DK_DEC) begin
        assume (i_dec.basket == i_dec.order_id[0]);
      end
    end
    // Risk never fills the queue: the reserve keeps room for its tokens
    assume (!(u_dut.q_push && u_dut.q_full && !u_dut.q_pop));
  end

`ifdef COVER
  // Reachability of the events the properties are about
  c_good_burst_two_groups :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ord_valid && i_ord_ready && ord_last && !ord_abort && u_props.open_r &&
      (u_dut.members_r == 2));

  c_frame_abort :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ord_valid && i_ord_ready && ord_last && ord_abort && (ord_data != '0));

  c_kill_cut_after_group :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ord_valid && i_ord_ready && u_props.cut && u_props.open_r && !u_props.in_group);

  c_kill_cut_after_first :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ord_valid && i_ord_ready && u_props.cut && (u_props.legs_due_r == 2'd1) &&
      (u_props.next_leg_r == 2'd1));

  c_kill_cut_after_basket_a :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ord_valid && i_ord_ready && u_props.cut && (u_props.legs_due_r == 2'd2));

  c_kill_cut_after_basket_b :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ord_valid && i_ord_ready && u_props.cut && (u_props.legs_due_r == 2'd1) &&
      (u_props.next_leg_r == 2'd2));

  c_good_burst_ends_on_leg_c :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ord_valid && i_ord_ready && ord_last && !ord_abort && (ord_data[32+:8] == 8'd2) &&
      (u_dut.members_r == 2));

  c_leg_c_released :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ord_valid && i_ord_ready && !ord_last && (ord_data[32+:8] == 8'd2));

  c_queue_reject :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) stat[4]);

  c_sent_two_pairs :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      sent_valid && ((sent_pairs & (sent_pairs - 1'b1)) != '0));
`endif

endmodule

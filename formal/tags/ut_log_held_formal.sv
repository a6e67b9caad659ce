// Formal harness of the decision log's held tags, on its outcome queues
module ut_log_held_formal
  import ut_pkg::*;
  import ut_audit_pkg::*;
#(
    parameter int unsigned DEPTH = AUD_QUEUE_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic      i_enable,
    input logic      i_rej_valid,
    input risk_rej_t i_rej,
    input logic      i_out_valid,
    input bld_out_t  i_out,
    input ts_t       i_chk_through,
    input ts_t       i_now,

    output msg_tag_vec_t o_tag_held
);

  localparam int unsigned FIFO_ENTRIES = DEPTH + 4;
  localparam int unsigned NUM_ENTRIES = 1 + 2 * FIFO_ENTRIES;

  // Reset in the first cycle
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // The watched tag, free and fixed
  msg_tag_t watch_r;

  always_ff @(posedge i_clk) begin
    watch_r <= watch_r;
  end

  logic valid_out;
  aud_out_t entry_out;
  logic lost_rej;
  logic lost_out;

  // The queues' depth is a package constant, so a smaller proof size is set
  // on the instances
  defparam u_dut.u_rej_fifo.DEPTH = DEPTH, u_dut.u_out_fifo.DEPTH = DEPTH;

  ut_audit_queue u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_enable     (i_enable),
      .i_rej_valid  (i_rej_valid),
      .i_rej        (i_rej),
      .i_out_valid  (i_out_valid),
      .i_out        (i_out),
      .i_chk_through(i_chk_through),
      .i_now        (i_now),
      .o_valid      (valid_out),
      .o_entry      (entry_out),
      .o_lost_rej   (lost_rej),
      .o_lost_out   (lost_out),
      .o_tag_held   (o_tag_held)
  );

  // Places an outcome can be in: the builder outcome's input register, and
  // each queue's RAM, read in flight and head buffer. A risk reject in its
  // input register is not held yet.
  logic [NUM_ENTRIES-1:0] valid;
  msg_tag_t [NUM_ENTRIES-1:0] tag;
  aud_out_t rej_read;
  aud_out_t out_read;
  aud_out_t rej_buf;
  aud_out_t out_buf;

  always_comb begin
    valid[0] = u_dut.out_in_valid_r;
    tag[0]   = u_dut.out_in_r.meta.info.trace.tag;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      aud_out_t entry;
      entry = u_dut.u_rej_fifo.u_ram.g_array.mem_r[i];
      valid[1+i] = ((i + DEPTH - 32'(u_dut.u_rej_fifo.rd_ptr_r)) % DEPTH) <
          32'(u_dut.u_rej_fifo.ram_count_r);
      tag[1+i] = entry.meta.info.trace.tag;
      entry = u_dut.u_out_fifo.u_ram.g_array.mem_r[i];
      valid[1+FIFO_ENTRIES+i] = ((i + DEPTH - 32'(u_dut.u_out_fifo.rd_ptr_r)) % DEPTH) <
          32'(u_dut.u_out_fifo.ram_count_r);
      tag[1+FIFO_ENTRIES+i] = entry.meta.info.trace.tag;
    end
    rej_read = u_dut.u_rej_fifo.rdata;
    out_read = u_dut.u_out_fifo.rdata;
    valid[1+DEPTH] = u_dut.u_rej_fifo.inflight_r;
    tag[1+DEPTH] = rej_read.meta.info.trace.tag;
    valid[1+FIFO_ENTRIES+DEPTH] = u_dut.u_out_fifo.inflight_r;
    tag[1+FIFO_ENTRIES+DEPTH] = out_read.meta.info.trace.tag;
    for (int unsigned j = 0; j < 3; j++) begin
      rej_buf = u_dut.u_rej_fifo.buf_r[j];
      out_buf = u_dut.u_out_fifo.buf_r[j];
      valid[2+DEPTH+j] = j < 32'(u_dut.u_rej_fifo.buf_count_r);
      tag[2+DEPTH+j] = rej_buf.meta.info.trace.tag;
      valid[2+FIFO_ENTRIES+DEPTH+j] = j < 32'(u_dut.u_out_fifo.buf_count_r);
      tag[2+FIFO_ENTRIES+DEPTH+j] = out_buf.meta.info.trace.tag;
    end
  end

  ut_held_props #(
      .NUM_ENTRIES(NUM_ENTRIES),
      .COUNT_W    (3),
      .COUNTED    (1'b0)
  ) u_props (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_held (o_tag_held),
      .i_count(u_dut.u_tag_hold.count_r),
      .i_valid(valid),
      .i_tag  (tag),
      .i_watch(watch_r)
  );

  // Lemmas on the queues' pointers, counts and head buffers
  logic ok_rej_fifo;
  logic ok_out_fifo;

  assign ok_rej_fifo = (32'(u_dut.u_rej_fifo.ram_count_r) <= DEPTH) &&
      (32'(u_dut.u_rej_fifo.wr_ptr_r) ==
       (32'(u_dut.u_rej_fifo.rd_ptr_r) + 32'(u_dut.u_rej_fifo.ram_count_r)) % DEPTH) &&
      (32'(u_dut.u_rej_fifo.buf_count_r) + 32'(u_dut.u_rej_fifo.inflight_r) <= 3);
  assign ok_out_fifo = (32'(u_dut.u_out_fifo.ram_count_r) <= DEPTH) &&
      (32'(u_dut.u_out_fifo.wr_ptr_r) ==
       (32'(u_dut.u_out_fifo.rd_ptr_r) + 32'(u_dut.u_out_fifo.ram_count_r)) % DEPTH) &&
      (32'(u_dut.u_out_fifo.buf_count_r) + 32'(u_dut.u_out_fifo.inflight_r) <= 3);

`ifdef FORMAL
  // Slots of each queue's RAM that hold the watched tag
  logic [2:0] rej_tracked;
  logic [2:0] out_tracked;
  logic rej_tracked_ok;
  logic out_tracked_ok;
  msg_tag_t [DEPTH-1:0] rej_slot_tag;
  msg_tag_t [DEPTH-1:0] out_slot_tag;
  aud_out_t rej_push;
  aud_out_t out_push;

  assign rej_push = u_dut.u_rej_fifo.i_wdata;
  assign out_push = u_dut.u_out_fifo.i_wdata;

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      rej_slot_tag[i] = tag[1+i];
      out_slot_tag[i] = tag[1+FIFO_ENTRIES+i];
    end
  end

  ut_fifo_watch #(
      .DEPTH   (DEPTH),
      .TRACKERS(FANOUT)
  ) u_rej_watch (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_watch   (watch_r),
      .i_push    (u_dut.u_rej_fifo.i_push),
      .i_push_tag(rej_push.meta.info.trace.tag),
      .i_wr_ptr  (u_dut.u_rej_fifo.wr_ptr_r),
      .i_read    (u_dut.u_rej_fifo.read),
      .i_rd_ptr  (u_dut.u_rej_fifo.rd_ptr_r),
      .i_count   (u_dut.u_rej_fifo.ram_count_r),
      .i_slot_tag(rej_slot_tag),
      .o_tracked (rej_tracked),
      .o_ok      (rej_tracked_ok)
  );

  ut_fifo_watch #(
      .DEPTH   (DEPTH),
      .TRACKERS(FANOUT)
  ) u_out_watch (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_watch   (watch_r),
      .i_push    (u_dut.u_out_fifo.i_push),
      .i_push_tag(out_push.meta.info.trace.tag),
      .i_wr_ptr  (u_dut.u_out_fifo.wr_ptr_r),
      .i_read    (u_dut.u_out_fifo.read),
      .i_rd_ptr  (u_dut.u_out_fifo.rd_ptr_r),
      .i_count   (u_dut.u_out_fifo.ram_count_r),
      .i_slot_tag(out_slot_tag),
      .o_tracked (out_tracked),
      .o_ok      (out_tracked_ok)
  );

  // Outcomes of the watched tag outside the RAMs, in the log or its reject
  // register, and those arriving now
  logic [3:0] outside;
  logic [4:0] alive;
  logic [1:0] arriving;
  logic ok_count;

  always_comb begin
    outside = 4'(valid[0] && (tag[0] == watch_r));
    for (int unsigned q = 0; q < 2; q++) begin
      for (int unsigned j = 0; j < 4; j++) begin
        int unsigned e;
        e = 1 + q * FIFO_ENTRIES + DEPTH + j;
        outside += 4'(valid[e] && (tag[e] == watch_r));
      end
    end
  end

  assign ok_count = (5'(u_dut.u_tag_hold.count_r[watch_r]) ==
                     5'(outside) + 5'(rej_tracked) + 5'(out_tracked));
  assign alive = 5'(outside) + 5'(rej_tracked) + 5'(out_tracked) +
      5'(u_dut.rej_in_valid_r && (u_dut.rej_in_r.meta.info.trace.tag == watch_r));
  assign arriving = 2'(i_enable && i_out_valid && (i_out.info.trace.tag == watch_r)) +
      2'(i_enable && i_rej_valid && (i_rej.info.trace.tag == watch_r));

  e_rej_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_rej_fifo);

  e_out_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_out_fifo);

  e_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_count);

  e_rej_tracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rej_tracked_ok);

  e_out_tracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_tracked_ok);

  // Assumptions
  always_comb begin
`ifdef START_ANY
    if (first_r) begin
      assume (i_rst_n && ok_rej_fifo && ok_out_fifo && ok_count && rej_tracked_ok &&
              out_tracked_ok && u_props.ok_held && (alive <= 5'(FANOUT)));
    end
`else
    if (first_r) begin
      assume (!i_rst_n);
    end
`endif
    // One decision a fan-out lane, so at most four outcomes of a message
    assume (6'(alive) + 6'(arriving) <= 6'(FANOUT));
  end
`else
  e_rej_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_rej_fifo)
  else $error("ut_log_held_formal: reject queue out of shape");

  e_out_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_out_fifo)
  else $error("ut_log_held_formal: outcome queue out of shape");
`endif

`ifdef COVER
  c_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      u_dut.out_pop && (u_dut.out_head.meta.info.trace.tag == watch_r) &&
      (u_dut.u_tag_hold.count_r[watch_r] == 3'd2));

  c_lost :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      lost_out && (u_dut.out_in_r.meta.info.trace.tag == watch_r));
`endif

endmodule

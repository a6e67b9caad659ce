// Outcome queues of the decision log. Risk rejects and builder outcomes wait
// in a queue each until the monitor has passed every event up to their own
// cycle, and leave one a cycle, the older head first and risk first on a tie.
module ut_audit_queue
  import ut_pkg::*;
  import ut_audit_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic      i_enable,
    input logic      i_rej_valid,
    input risk_rej_t i_rej,
    input logic      i_out_valid,
    input bld_out_t  i_out,
    input ts_t       i_chk_through,
    input ts_t       i_now,

    output logic     o_valid,
    output aud_out_t o_entry,
    output logic     o_lost_rej,
    output logic     o_lost_out,

    // Tags of the outcomes waiting here
    output msg_tag_vec_t o_tag_held
);

  localparam int unsigned ENTRY_W = $bits(aud_out_t);

  aud_out_t rej_entry;
  aud_out_t out_entry;
  logic rej_in_valid_r;
  logic out_in_valid_r;
  aud_out_t rej_in_r;
  aud_out_t out_in_r;
  aud_out_t rej_head;
  aud_out_t out_head;
  logic rej_push;
  logic out_push;
  logic rej_full;
  logic out_full;
  logic rej_empty;
  logic out_empty;
  logic rej_head_valid;
  logic out_head_valid;
  logic rej_pop;
  logic out_pop;
  logic rej_ok;
  logic out_ok;
  logic rej_next;
  logic out_next;

  ts_t through_r;
  ts_t now_r;
  ts_t now_old_r;
  ts_t now_older_r;
  logic valid_r;
  aud_out_t entry_r;

  // Queue entries
  always_comb begin
    rej_entry.meta = '{
        risk: 1'b1,
        order_id: i_rej.order_id,
        pair: i_rej.pair,
        outcome: OUT_REJECT,
        reason: i_rej.reason,
        info: i_rej.info
    };
    rej_entry.ts = i_now;
    out_entry.meta = '{
        risk: 1'b0,
        order_id: i_out.order_id,
        pair: i_out.pair,
        outcome: i_out.outcome,
        reason: i_out.reason,
        info: i_out.info
    };
    out_entry.ts = i_now;
  end

  // Outcomes are registered with their cycle before the queues, because
  // risk's reject settles late in its cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rej_in_valid_r <= 1'b0;
      out_in_valid_r <= 1'b0;
    end else begin
      rej_in_valid_r <= i_enable && i_rej_valid;
      out_in_valid_r <= i_enable && i_out_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    rej_in_r <= rej_entry;
    out_in_r <= out_entry;
  end

  assign rej_push   = rej_in_valid_r && !rej_full;
  assign out_push   = out_in_valid_r && !out_full;
  assign o_lost_rej = rej_in_valid_r && rej_full;
  assign o_lost_out = out_in_valid_r && out_full;

  ut_audit_fifo #(
      .DEPTH(AUD_QUEUE_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_rej_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (rej_push),
      .i_wdata     (rej_in_r),
      .o_full      (rej_full),
      .i_pop       (rej_pop),
      .o_head_valid(rej_head_valid),
      .o_head      (rej_head),
      .o_empty     (rej_empty)
  );

  ut_audit_fifo #(
      .DEPTH(AUD_QUEUE_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_out_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (out_push),
      .i_wdata     (out_in_r),
      .o_full      (out_full),
      .i_pop       (out_pop),
      .o_head_valid(out_head_valid),
      .o_head      (out_head),
      .o_empty     (out_empty)
  );

  // Monitor progress, and the timestamp three cycles old
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      through_r <= '0;
      now_r <= '0;
      now_old_r <= '0;
      now_older_r <= '0;
    end else begin
      through_r <= i_chk_through;
      now_r <= i_now;
      now_old_r <= now_r;
      now_older_r <= now_old_r;
    end
  end

  // Head selection. An outcome reaches its queue's head four cycles after
  // its own cycle, so a head may leave only once its cycle is four cycles
  // old: every outcome that could precede it is then at a head as well.
  always_comb begin
    rej_ok   = (rej_head.ts <= through_r) && (rej_head.ts < now_older_r);
    out_ok   = (out_head.ts <= through_r) && (out_head.ts < now_older_r);
    rej_next = rej_head_valid && (!out_head_valid || (rej_head.ts <= out_head.ts));
    out_next = out_head_valid && !rej_next;
    rej_pop  = rej_next && rej_ok;
    out_pop  = out_next && out_ok;
  end

  // Entry to the build pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= rej_pop || out_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rej_pop) begin
      entry_r <= rej_head;
    end else if (out_pop) begin
      entry_r <= out_head;
    end
  end

  assign o_valid = valid_r;
  assign o_entry = entry_r;

  // Held tags. A builder outcome counts from its own cycle, before the input
  // register, so that the hold follows the builder's without a gap. A risk
  // reject counts a cycle later, after the register, because it settles late.
  // Both count until they leave for the build pipeline or are lost.
  ut_tag_hold #(
      .TAG_W     (MSG_TAG_W),
      .NUM_ADD   (2),
      .NUM_REMOVE(4),
      .COUNT_W   (3)
  ) u_tag_hold (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_add({i_enable && i_out_valid, rej_in_valid_r}),
      .i_add_tag({i_out.info.trace.tag, rej_in_r.meta.info.trace.tag}),
      .i_remove({o_lost_out, o_lost_rej, out_pop, rej_pop}),
      .i_remove_tag({
        out_in_r.meta.info.trace.tag,
        rej_in_r.meta.info.trace.tag,
        out_head.meta.info.trace.tag,
        rej_head.meta.info.trace.tag
      }),
      .o_held(o_tag_held)
  );

`ifndef SYNTHESIS
  ts_t  last_ts_r;
  logic seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r <= 1'b0;
      last_ts_r <= '0;
    end else if (valid_r) begin
      seen_r <= 1'b1;
      last_ts_r <= entry_r.ts;
    end
  end

  a_one_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rej_pop && out_pop))
  else $error("ut_audit_queue: both queues popped in one cycle");

  a_pop_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r |-> entry_r.ts <= $past(
      through_r
  ) && entry_r.ts < $past(
      now_older_r
  ))
  else $error("ut_audit_queue: outcome left before the monitor passed it");

  a_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   valid_r && seen_r |-> last_ts_r <= entry_r.ts)
  else $error("ut_audit_queue: outcomes left out of order");

  a_rej_head_arrives :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rej_empty |-> ##[0:2] rej_head_valid)
  else $error("ut_audit_queue: queued reject slow to reach its head");

  a_out_head_arrives :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !out_empty |-> ##[0:2] out_head_valid)
  else $error("ut_audit_queue: queued outcome slow to reach its head");

  a_now_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> i_now == now_r + 1'b1)
  else $error("ut_audit_queue: timestamp did not advance by one");
`endif

endmodule

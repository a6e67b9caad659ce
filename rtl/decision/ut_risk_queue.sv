// Risk's input queue and the queue of its queue rejects. Decisions and tokens
// wait in order, and the head bypasses the queue when it is empty. A decision
// that starts early leaves the queue but keeps its entry until the start
// stands, and comes back as the head when the start is dropped. A decision
// that finds the queue nearly full is refused, and its reject waits in its
// own queue for a cycle in which no checked result is due.
module ut_risk_queue
  import ut_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 8,
    parameter int unsigned QUEUE_RESERVE = 2,
    parameter int unsigned REJ_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Decisions and tokens from the FSM
    input logic i_dec_valid,
    input dec_t i_dec,

    // Head of the queue, taken when it starts
    output logic o_head_valid,
    output dec_t o_head,
    input  logic i_start,

    // Early starts: the start in this cycle is early, and the early start of
    // the cycle before is dropped in this one
    input logic i_early,
    input logic i_drop,

    // Queue rejects, presented in cycles with no checked result due
    input  logic      i_result_due,
    output logic      o_rej_valid,
    output risk_rej_t o_rej
);

  localparam int unsigned QCOUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned DEC_W = $bits(dec_t);

  logic q_full;
  logic q_empty;
  logic q_push;
  logic q_pop;
  logic queue_rej;
  logic q_at_limit;
  logic q_over_limit;
  logic [DEC_W-1:0] q_head_bits;
  logic [QCOUNT_W-1:0] q_count;

  // Early start held outside the queue
  logic early_r;
  logic retry_r;
  dec_t held_r;
  logic retry;
  logic start_free;
  logic [QCOUNT_W:0] entries;

  assign retry = i_drop || retry_r;

  assign o_head_valid = retry || !q_empty || i_dec_valid;
  assign o_head = retry ? held_r : (q_empty ? i_dec : dec_t'(q_head_bits));
  assign q_pop = !retry && !q_empty && i_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      early_r <= 1'b0;
      retry_r <= 1'b0;
    end else begin
      early_r <= i_start && i_early;
      retry_r <= retry && !i_start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start && i_early) held_r <= o_head;
  end

  // A head that starts in the arrival cycle frees its entry for the arrival,
  // so the limit counts only the entries that stay. An early start keeps its
  // entry and frees it in the next cycle unless it is dropped, so the count
  // holds the dropped decision and not one whose early start stands. Both
  // compares read registers, and only the start comes late.
  assign entries = (QCOUNT_W + 1)'(q_count) + (QCOUNT_W + 1)'(retry);
  assign start_free = i_start && !i_early;
  assign q_at_limit = entries >= (QCOUNT_W + 1)'(QUEUE_DEPTH - QUEUE_RESERVE);
  assign q_over_limit = entries > (QCOUNT_W + 1)'(QUEUE_DEPTH - QUEUE_RESERVE);
  assign queue_rej = i_dec_valid && i_dec.kind == DK_DEC && !q_empty &&
                     (q_over_limit || (q_at_limit && !start_free));
  assign q_push = i_dec_valid && !(!retry && q_empty && i_start) && !queue_rej;

  // The queue holds more bits than synthesis builds as a memory, so it is
  // kept in registers
  ut_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(DEC_W),
      .FLOPS(1'b1)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (q_push),
      .i_wdata(i_dec),
      .o_full (q_full),
      .i_pop  (q_pop),
      .o_rdata(q_head_bits),
      .o_empty(q_empty),
      .o_count(q_count)
  );

  // Queue rejects
  logic rq_empty;
  logic rq_full;
  risk_rej_t rq_head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(REJ_DEPTH+1)-1:0] rq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  risk_rej_t queue_rej_rec;
  logic rq_pop;
  logic rq_bypass;
  logic rq_push;

  assign queue_rej_rec = '{
          order_id: i_dec.order_id,
          pair: i_dec.pair,
          reason: REJ_RISK_QUEUE,
          info: '{
              trace: i_dec.trace,
              epoch: i_dec.epoch,
              action: i_dec.action,
              basket: i_dec.basket
          }
      };

  assign rq_pop = !i_result_due && !rq_empty;
  assign rq_bypass = !i_result_due && rq_empty && queue_rej;
  assign rq_push = queue_rej && !rq_bypass;

  ut_fifo #(
      .DEPTH(REJ_DEPTH),
      .WIDTH($bits(risk_rej_t))
  ) u_rej_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rq_push),
      .i_wdata(queue_rej_rec),
      .o_full (rq_full),
      .i_pop  (rq_pop),
      .o_rdata(rq_head),
      .o_empty(rq_empty),
      .o_count(rq_count)
  );

  assign o_rej_valid = rq_pop || rq_bypass;
  assign o_rej = rq_empty ? queue_rej_rec : rq_head;

`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) q_push |-> !q_full || q_pop)
  else $error("ut_risk_queue: input queue overflow");

  a_decision_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   q_push && i_dec.kind == DK_DEC |=>
                   q_count <= QCOUNT_W'(QUEUE_DEPTH - QUEUE_RESERVE))
  else $error("ut_risk_queue: a decision took a reserved entry");

  a_rej_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rq_push |-> !rq_full)
  else $error("ut_risk_queue: reject queue overflow");

  a_start_has_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_head_valid)
  else $error("ut_risk_queue: start without a head");

  a_drop_after_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drop |-> early_r)
  else $error("ut_risk_queue: an early start dropped that was not made");

  a_retry_not_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retry && i_start |-> !i_early)
  else $error("ut_risk_queue: a dropped decision started early again");

  a_held_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entries <= (QCOUNT_W + 1)'(QUEUE_DEPTH))
  else $error("ut_risk_queue: more entries than the queue holds");
`endif

endmodule

// Pair-update issue: the checked fan-out lanes of a BBO leave one a cycle
// from the cycle its ask price arrives, into an 8-entry queue that the
// output register bypasses when empty. A record is sent only against a
// credit of the estimator's skid buffer, and the estimator's and
// comparators' table reads and commit strobes leave with it from registers.
// Frame-end and commit records keep their place in the stream: one that
// arrives while a message's lanes are still being issued waits in a small
// hold queue until they are done. Each update's mid vectors are formed here
// from the message's quote and weight and the lane's WEIGHTED bit.
module ut_book_issue
  import ut_pkg::*;
  import ut_book_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Lane records of the message being fetched
    input logic                 i_fetch,
    input logic                 i_lanes_set,
    input logic      [LANE_W:0] i_lanes_total,
    input logic                 i_rec_valid,
    input lane_rec_t            i_rec,

    // Ask price of a valid BBO
    input logic       i_start,
    input issue_ctx_t i_ctx,

    // Frame-end and commit records
    input logic     i_ctl_valid,
    input ctl_rec_t i_ctl,

    // Pair stream
    output logic  o_pupd_valid,
    input  logic  i_pupd_credit,
    output pupd_t o_pupd,

    // Estimator and comparator tables, with the record on the pair stream
    output logic  o_cfg_rd_en,
    output pair_t o_cfg_rd_pair,
    output logic  o_cfg_commit,

    // Lane activity and the FANOUT event
    output logic      o_lane_enter,
    output logic      o_pending,
    output stage_ev_t o_ev_fanout,

    output logic o_drop
);

  localparam int unsigned COUNT_W = $clog2(PUPD_QUEUE_DEPTH + 1);
  localparam int unsigned HOLD_COUNT_W = $clog2(HOLD_DEPTH + 1);
  localparam int unsigned CREDIT_W = $clog2(PUPD_CREDITS + 1);

  // Lane context
  lane_rec_t [FANOUT-1:0] rec_r;
  logic [LANE_W:0] rec_count_r;
  logic [LANE_W:0] total_r;
  logic [LANE_W:0] index_r;
  logic active_r;
  issue_ctx_t ctx_r;
  logic [HOLD_COUNT_W-1:0] older_r;

  logic [LANE_W:0] total;
  logic active;
  issue_ctx_t ctx;
  logic [HOLD_COUNT_W-1:0] older;
  logic pending;
  logic available;
  lane_rec_t current;
  wmid_t [1:0] mid_vec;
  logic resolve;
  logic lane_enter;

  // Hold queue
  logic hold_push;
  logic hold_pop;
  logic hold_full;
  logic hold_empty;
  ctl_rec_t hold_head;
  logic [HOLD_COUNT_W-1:0] hold_count;
  logic ctl_direct;

  // Credits
  logic [CREDIT_W-1:0] credit_r;
  logic credit_ok;
  logic send;
  pupd_t send_data;

  // Main queue and output register
  logic enter;
  pupd_t enter_data;
  logic room;
  logic fifo_push;
  logic fifo_pop;
  logic fifo_full;
  logic fifo_empty;
  pupd_t fifo_head;
  logic [COUNT_W-1:0] fifo_count;
  logic bypass;
  logic out_valid_r;
  pupd_t out_r;
  logic rd_en_r;
  logic commit_r;
  stage_ev_t ev_fanout_r;

  function automatic pupd_t ctl_to_pupd(ctl_rec_t ctl);
    pupd_t result;
    result = '0;
    result.kind = ctl.kind;
    result.epoch = ctl.epoch;
    result.trace.seq = ctl.seq;
    result.trace.frame_id = ctl.frame_id;
    result.fend = ctl.fend;
    return result;
  endfunction

  // Current lane
  assign total = i_lanes_set ? i_lanes_total : total_r;
  assign active = active_r || i_start;

  // A message starts only after the fetch that cleared active_r, so the
  // context is picked by active_r and not by the late start
  assign ctx = active_r ? ctx_r : i_ctx;
  assign older = i_start ? hold_count : older_r;
  assign pending = active && (index_r < total);
  assign available = (index_r < rec_count_r) || (i_rec_valid && (index_r == rec_count_r));
  assign current = (index_r < rec_count_r) ? rec_r[index_r[LANE_W-1:0]] : i_rec;
  assign resolve = pending && available;

  // Mid vectors. The ask comes late for the first lane, and only the ask
  // rows of the weighted mid wait for it.
  ut_book_mid u_mid (
      .i_bid     (ctx.quote.bid),
      .i_ask     (ctx.quote.ask),
      .i_weight  (ctx.weight),
      .i_weighted(current.weighted),
      .o_mid_vec (mid_vec)
  );

  // A credit is spent in the cycle it comes back, which closes the loop in
  // two cycles and keeps one record a cycle going
  assign credit_ok = (credit_r != '0) || i_pupd_credit;

  // Queue input: a lane first, then the hold queue, then a new record
  assign fifo_pop = !fifo_empty && credit_ok;
  assign room = !fifo_full || fifo_pop;

  assign lane_enter = resolve && current.ok && (older == '0) && room;
  assign o_drop = resolve && current.ok && !lane_enter;
  assign hold_pop = !hold_empty && room && !lane_enter && (!pending || (older != '0));
  assign ctl_direct = i_ctl_valid && hold_empty && !pending && room;
  assign hold_push = i_ctl_valid && !ctl_direct;

  always_comb begin
    enter = 1'b0;
    enter_data = '0;
    if (lane_enter) begin
      enter = 1'b1;
      enter_data.kind = PK_UPD;
      enter_data.pair = current.pair;
      enter_data.leg_mask = current.leg_mask;
      enter_data.slot = current.slot;
      enter_data.quote = ctx.quote;
      enter_data.mid_vec = mid_vec;
      enter_data.tradable = current.tradable;
      enter_data.epoch = ctx.epoch;
      enter_data.trace = '{
          seq: ctx.seq,
          msg_idx: ctx.msg_idx,
          frame_id: ctx.frame_id,
          tag: ctx.tag,
          lane: current.lane
      };
    end else if (hold_pop) begin
      enter = 1'b1;
      enter_data = ctl_to_pupd(hold_head);
    end else if (ctl_direct) begin
      enter = 1'b1;
      enter_data = ctl_to_pupd(i_ctl);
    end
  end

  assign bypass = enter && fifo_empty && credit_ok;
  assign fifo_push = enter && !bypass;
  assign send = fifo_pop || bypass;
  assign send_data = fifo_pop ? fifo_head : enter_data;

  // Lane context
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_count_r <= '0;
      total_r <= '0;
      index_r <= '0;
      active_r <= 1'b0;
      older_r <= '0;
    end else begin
      if (i_fetch) begin
        rec_count_r <= '0;
        total_r <= '0;
        index_r <= '0;
        active_r <= 1'b0;
      end else begin
        if (i_rec_valid) begin
          rec_count_r <= rec_count_r + 1'b1;
        end
        if (i_lanes_set) begin
          total_r <= i_lanes_total;
        end
        if (resolve) begin
          index_r <= index_r + 1'b1;
        end
        if (i_start) begin
          active_r <= 1'b1;
        end
      end
      if (i_start || (hold_pop && (older_r != '0))) begin
        older_r <= older - HOLD_COUNT_W'(hold_pop && (older != '0));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rec_valid && !i_fetch) begin
      rec_r[rec_count_r[LANE_W-1:0]] <= i_rec;
    end
    if (i_start) begin
      ctx_r <= i_ctx;
    end
  end

  ut_fifo #(
      .DEPTH(HOLD_DEPTH),
      .WIDTH($bits(ctl_rec_t))
  ) u_hold (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (hold_push),
      .i_wdata(i_ctl),
      .o_full (hold_full),
      .i_pop  (hold_pop),
      .o_rdata(hold_head),
      .o_empty(hold_empty),
      .o_count(hold_count)
  );

  ut_fifo #(
      .DEPTH(PUPD_QUEUE_DEPTH),
      .WIDTH($bits(pupd_t))
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (fifo_push),
      .i_wdata(enter_data),
      .o_full (fifo_full),
      .i_pop  (fifo_pop),
      .o_rdata(fifo_head),
      .o_empty(fifo_empty),
      .o_count(fifo_count)
  );

  // Credits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= CREDIT_W'(PUPD_CREDITS);
    end else begin
      credit_r <= credit_r + CREDIT_W'(i_pupd_credit) - CREDIT_W'(send);
    end
  end

  // Output register and the strobes of the record on it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      rd_en_r <= 1'b0;
      commit_r <= 1'b0;
    end else begin
      out_valid_r <= send;
      rd_en_r <= send && (send_data.kind == PK_UPD);
      commit_r <= send && (send_data.kind == PK_COMMIT);
    end
  end

  always_ff @(posedge i_clk) begin
    if (send) begin
      out_r <= send_data;
    end
  end

  assign o_pupd_valid = out_valid_r;
  assign o_pupd = out_r;
  assign o_cfg_rd_en = rd_en_r;
  assign o_cfg_rd_pair = out_r.pair;
  assign o_cfg_commit = commit_r;

  // FANOUT event, one cycle after an update is on the pair stream
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_fanout_r <= '0;
    end else begin
      ev_fanout_r <= '{
          valid: rd_en_r,
          tag: out_r.trace.tag,
          lane: out_r.trace.lane,
          last: 1'b0
      };
    end
  end

  assign o_lane_enter = lane_enter;
  assign o_pending = pending;
  assign o_ev_fanout = ev_fanout_r;

`ifndef SYNTHESIS
  a_hold_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_push |-> (!hold_full || hold_pop))
  else $error("ut_book_issue: hold queue overflow, a frame-end or commit record is lost");

  a_start_after_fetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !active_r)
  else $error("ut_book_issue: message started without a fetch since the last one");

  a_mid_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lane_enter |->
      ((mid_vec[0] + mid_vec[1]) == (current.weighted ?
      ((wmid_t'(ctx.quote.bid) + wmid_t'(ctx.quote.ask)) <<< MID_FRAC) +
      (wmid_t'(ctx.quote.ask) - wmid_t'(ctx.quote.bid)) * wmid_t'(ctx.weight) :
      (wmid_t'(ctx.quote.bid) + wmid_t'(ctx.quote.ask)) <<< MID_FRAC)))
  else $error("ut_book_issue: mid vectors do not sum to the mid");

  a_fetch_after_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fetch |-> !pending)
  else $error("ut_book_issue: next fetch before the lanes were issued");

  a_records_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rec_valid |-> (32'(rec_count_r) < FANOUT))
  else $error("ut_book_issue: more records than lanes");

  a_credit_returned_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pupd_credit |-> (32'(credit_r) < PUPD_CREDITS))
  else $error("ut_book_issue: credit returned for a record that was not sent");

  // The next count is taken wide and signed, because the register itself
  // wraps within its range
  a_credits_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((int'(credit_r) + int'(i_pupd_credit) - int'(send)) >= 0) &&
      ((int'(credit_r) + int'(i_pupd_credit) - int'(send)) <= int'(PUPD_CREDITS)))
  else $error("ut_book_issue: credit count leaves 0 to PUPD_CREDITS");

  a_strobes_with_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_cfg_rd_en || o_cfg_commit) |-> o_pupd_valid)
  else $error("ut_book_issue: table strobe without a record on the pair stream");

  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(fifo_count) <= PUPD_QUEUE_DEPTH)
  else $error("ut_book_issue: queue count out of range");
`endif

endmodule

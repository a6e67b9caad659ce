// Record builder of the decision log. An outcome that has left its queue
// reads its trigger's stage timestamps from the history, turns each into a
// delta from the ingress timestamp (saturated, or all ones when the stage
// lies outside the trigger's window), and leaves as a numbered record four
// cycles later. The pipeline has no stall.
module ut_audit_build
  import ut_pkg::*;
  import ut_audit_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic     i_valid,
    input aud_out_t i_entry,

    output logic                           o_rd_valid,
    output msg_tag_t                       o_rd_tag,
    output lane_t                          o_rd_lane,
    input  ts_t      [AUD_HIST_STAGES-1:0] i_ts,

    output logic     o_valid,
    output log_rec_t o_rec
);

  logic s2_valid_r;
  logic s3_valid_r;
  logic s4_valid_r;
  logic rec_valid_r;
  aud_out_t s2_r;
  aud_out_t s3_r;
  aud_meta_t s4_r;
  ts_t [AUD_HIST_STAGES-1:0] ts_r;
  ts_t base;
  aud_delta_t [NUM_STAGES-1:1] delta;
  aud_delta_t [NUM_STAGES-1:1] delta_r;
  logic [LOG_DELTA_W-1:0] d[1:NUM_STAGES-1];
  logic [63:0] serial_r;
  log_rec_t rec_r;

  // History read
  assign o_rd_valid = i_valid;
  assign o_rd_tag   = i_entry.meta.info.trace.tag;
  assign o_rd_lane  = i_entry.meta.info.trace.lane;

  // Valid flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r  <= 1'b0;
      s3_valid_r  <= 1'b0;
      s4_valid_r  <= 1'b0;
      rec_valid_r <= 1'b0;
    end else begin
      s2_valid_r  <= i_valid;
      s3_valid_r  <= s2_valid_r;
      s4_valid_r  <= s3_valid_r;
      rec_valid_r <= s4_valid_r;
    end
  end

  // Entry and timestamps
  always_ff @(posedge i_clk) begin
    s2_r <= i_entry;
    s3_r <= s2_r;
    s4_r <= s3_r.meta;
    if (s2_valid_r) begin
      ts_r <= i_ts;
    end
  end

  assign base = ts_r[STG_INGRESS];

  // Deltas: reached inside [ingress, outcome], saturated at 0xFFFE
  //
  // We subtract and compare in 16-bit parts, so that no carry runs through
  // more than one part, because a 64-bit chain here was the block's latest
  // path. The delta is below 0xFFFE only when the stage's high parts exceed
  // the ingress's by exactly part 0's borrow (0 or 1), and that follows from
  // whether each part's own difference is 0, 1 or -0xFFFF.
  always_comb begin
    for (int s = 1; s < NUM_STAGES; s++) begin
      ts_t stage_ts;
      logic [DELTA_PARTS-1:0][LOG_DELTA_W:0] part_diff;
      logic [DELTA_PARTS-1:0] below;
      logic [DELTA_PARTS-1:0] equal;
      logic [DELTA_PARTS-1:0] one_above;
      logic [DELTA_PARTS-1:0] wrapped;
      logic [DELTA_PARTS-1:0] later;
      logic [DELTA_PARTS-1:0] same;
      logic [LOG_DELTA_W-1:0] low;
      logic before_base;
      logic high_zero;
      logic high_one;
      logic after_outcome;

      stage_ts = (s == int'(STG_VERDICT)) ? s3_r.ts : ts_r[s];

      // Parts against the ingress and the outcome
      for (int p = 0; p < DELTA_PARTS; p++) begin
        part_diff[p] = {1'b0, stage_ts[p*LOG_DELTA_W+:LOG_DELTA_W]} -
            {1'b0, base[p*LOG_DELTA_W+:LOG_DELTA_W]};
        below[p] = part_diff[p][LOG_DELTA_W];
        equal[p] = (part_diff[p] == '0);
        one_above[p] = (part_diff[p] == (LOG_DELTA_W + 1)'(1));
        wrapped[p] = (part_diff[p] == {1'b1, (LOG_DELTA_W)'(1)});
        later[p] = (stage_ts[p*LOG_DELTA_W+:LOG_DELTA_W] > s3_r.ts[p*LOG_DELTA_W+:LOG_DELTA_W]);
        same[p] = (stage_ts[p*LOG_DELTA_W+:LOG_DELTA_W] == s3_r.ts[p*LOG_DELTA_W+:LOG_DELTA_W]);
      end
      low = part_diff[0][LOG_DELTA_W-1:0];

      // Full compares, lowest part first
      before_base = 1'b0;
      after_outcome = 1'b0;
      for (int p = 0; p < DELTA_PARTS; p++) begin
        before_base   = below[p] || (equal[p] && before_base);
        after_outcome = later[p] || (same[p] && after_outcome);
      end
      if (s == int'(STG_VERDICT)) begin
        after_outcome = s3_r.meta.risk;
      end

      // High difference of 0 or 1, top part first
      high_zero = 1'b1;
      high_one  = 1'b0;
      for (int p = DELTA_PARTS - 1; p > 0; p--) begin
        high_one  = (one_above[p] && high_zero) || (wrapped[p] && high_one);
        high_zero = equal[p] && high_zero;
      end

      delta[s].reached = !before_base && !after_outcome;
      delta[s].sat = !(below[0] ? high_one : high_zero) || (low >= DELTA_SAT);
      delta[s].low = low;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      delta_r <= delta;
    end
  end

  always_comb begin
    for (int s = 1; s < NUM_STAGES; s++) begin
      if (!delta_r[s].reached) begin
        d[s] = DELTA_NONE;
      end else if (delta_r[s].sat) begin
        d[s] = DELTA_SAT;
      end else begin
        d[s] = delta_r[s].low;
      end
    end
  end

  // Record and serial
  //
  // The serial counts in two halves, the high one taking the low one's carry,
  // because a single 64-bit chain was the unit's latest path at medium effort.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      serial_r <= '0;
    end else if (s4_valid_r) begin
      serial_r[SERIAL_HALF-1:0] <= serial_r[SERIAL_HALF-1:0] + 1'b1;
      serial_r[63:SERIAL_HALF]  <= serial_r[63:SERIAL_HALF] + SERIAL_HALF'(&serial_r[SERIAL_HALF-1:0]);
    end
  end

  logic [TS_W-1:0] base_s4_r;

  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      base_s4_r <= base;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s4_valid_r) begin
      rec_r <= '{
          serial: serial_r,
          rsvd6: '0,
          d_verdict: d[STG_VERDICT],
          d_beat: d[STG_BEAT],
          d_order: d[STG_ORDER],
          d_risk: d[STG_RISK],
          d_decide: d[STG_DECIDE],
          d_compare: d[STG_COMPARE],
          d_estimate: d[STG_ESTIMATE],
          d_fanout: d[STG_FANOUT],
          d_book: d[STG_BOOK],
          d_field: d[STG_FIELD],
          d_lookup: d[STG_LOOKUP],
          frame_id: s4_r.info.trace.frame_id,
          order_id: s4_r.order_id,
          rsvd2: '0,
          legs: s4_r.info.basket ? 2'd3 : 2'd2,
          tag: s4_r.info.trace.tag,
          lane: s4_r.info.trace.lane,
          reason: s4_r.reason,
          outcome: s4_r.outcome,
          action: s4_r.info.action,
          epoch: s4_r.info.epoch,
          pair: s4_r.pair,
          msg_idx: s4_r.info.trace.msg_idx,
          ts_base: base_s4_r,
          seq: s4_r.info.trace.seq
      };
    end
  end

  assign o_valid = rec_valid_r;
  assign o_rec   = rec_r;

`ifndef SYNTHESIS
  logic [63:0] last_serial_r;
  logic first_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r <= 1'b1;
      last_serial_r <= '0;
    end else if (rec_valid_r) begin
      first_r <= 1'b0;
      last_serial_r <= rec_r.serial;
    end
  end

  a_serial_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rec_valid_r |-> (first_r ? rec_r.serial == '0 : rec_r.serial == last_serial_r + 1'b1))
  else $error("ut_audit_build: record serials not consecutive");

  a_reject_no_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s4_valid_r && s4_r.risk |-> d[STG_VERDICT] == DELTA_NONE)
  else $error("ut_audit_build: risk reject with a verdict delta");

  // Every reached stage lies between the ingress and the outcome
  for (genvar s = 1; s < NUM_STAGES - 1; s++) begin : g_window
    a_inside_outcome :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     s4_valid_r && !s4_r.risk && d[STG_VERDICT] != DELTA_NONE &&
                     d[s] != DELTA_NONE |-> d[s] <= d[STG_VERDICT])
    else $error("ut_audit_build: stage %0d after the outcome", s);
  end
`endif

endmodule

// Decision log. Every decision outcome waits until the integrity monitor has
// passed its stages, then becomes one record with the trigger's stage
// timestamps and goes into a RAM ring that drains as eight-beat records on
// an AXI4-Stream port. A full ring loses its oldest record not yet started.
module ut_audit
  import ut_pkg::*;
  import ut_audit_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input log_cfg_t i_cfg,

    // Outcomes
    input logic      i_rej_valid,
    input risk_rej_t i_rej,
    input logic      i_out_valid,
    input bld_out_t  i_out,

    // Monitor
    input stage_chk_t [NUM_STAGES-1:0] i_chk,
    input logic       [      TS_W-1:0] i_chk_through,
    input logic       [      TS_W-1:0] i_now,

    // Log port
    output logic             o_log_tvalid,
    input  logic             i_log_tready,
    output logic [LOG_W-1:0] o_log_tdata,
    output logic             o_log_tlast,

    // Status
    output logic [LOG_FILL_W-1:0] o_fill,
    output logic                  o_stat_record,
    output logic                  o_stat_overflow,
    output logic                  o_irq_ev,

    // Tags of the outcomes not yet built into records
    output msg_tag_vec_t o_tag_held
);

  localparam int unsigned PEND_W = 16;

  logic entry_valid;
  aud_out_t entry;
  logic lost_rej;
  logic lost_out;
  logic rd_valid;
  msg_tag_t rd_tag;
  lane_t rd_lane;
  ts_t [AUD_HIST_STAGES-1:0] hist_ts;
  logic rec_valid;
  log_rec_t rec;
  logic ring_overflow;
  logic [PEND_W-1:0] pend_r;
  logic [PEND_W+1:0] pend_sum;

  ut_audit_queue u_queue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_enable     (i_cfg.enable),
      .i_rej_valid  (i_rej_valid),
      .i_rej        (i_rej),
      .i_out_valid  (i_out_valid),
      .i_out        (i_out),
      .i_chk_through(i_chk_through),
      .i_now        (i_now),
      .o_valid      (entry_valid),
      .o_entry      (entry),
      .o_lost_rej   (lost_rej),
      .o_lost_out   (lost_out),
      .o_tag_held   (o_tag_held)
  );

  ut_audit_history u_history (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_chk     (i_chk),
      .i_rd_valid(rd_valid),
      .i_rd_tag  (rd_tag),
      .i_rd_lane (rd_lane),
      .o_ts      (hist_ts)
  );

  ut_audit_build u_build (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (entry_valid),
      .i_entry   (entry),
      .o_rd_valid(rd_valid),
      .o_rd_tag  (rd_tag),
      .o_rd_lane (rd_lane),
      .i_ts      (hist_ts),
      .o_valid   (rec_valid),
      .o_rec     (rec)
  );

  ut_audit_ring u_ring (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_wr_valid (rec_valid),
      .i_wr_rec   (rec),
      .i_irq_level(i_cfg.irq_level),
      .o_tvalid   (o_log_tvalid),
      .i_tready   (i_log_tready),
      .o_tdata    (o_log_tdata),
      .o_tlast    (o_log_tlast),
      .o_fill     (o_fill),
      .o_overflow (ring_overflow),
      .o_irq_ev   (o_irq_ev)
  );

  // Overflow pulses, up to three a cycle, leave one a cycle
  assign pend_sum = (PEND_W + 2)'(pend_r) + (PEND_W + 2)'(ring_overflow) +
      (PEND_W + 2)'(lost_rej) + (PEND_W + 2)'(lost_out) - (PEND_W + 2)'(pend_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= '0;
    end else if (pend_sum > (PEND_W + 2)'({PEND_W{1'b1}})) begin
      pend_r <= '1;
    end else begin
      pend_r <= PEND_W'(pend_sum);
    end
  end

  assign o_stat_record   = rec_valid;
  assign o_stat_overflow = (pend_r != '0);

`ifndef SYNTHESIS
  a_tdata_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_log_tvalid && !i_log_tready |=> o_log_tvalid && $stable(
      o_log_tdata
  ) && $stable(
      o_log_tlast
  ))
  else $error("ut_audit: log beat changed while stalled");

  a_record_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_log_tvalid && !(o_log_tlast && i_log_tready) |=> o_log_tvalid)
  else $error("ut_audit: record left the port before its last beat");

  a_idle_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_log_tvalid)
  else $error("ut_audit: log port valid during reset");

  a_pend_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_r != '1)
  else $error("ut_audit: overflow pulse counter saturated");
`endif

endmodule

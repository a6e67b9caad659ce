// Commit sequencer and the banked global risk values. An accepted COMMIT
// write raises the token request and marks every stage pulse outstanding.
// Each pulse then flips its tables, and the limit pulse also switches the
// global risk values, because the pair FSM samples them with the limits.
// Risk's pulse puts the epoch in force, and the commit ends once every pulse
// has come. A commit is refused whole when a pending structural change sits
// on a pair that is not drained.
module ut_cfg_commit
  import ut_pkg::*;
  import ut_reg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Software side
    input  logic                             i_commit_write,
    input  logic                             i_risk_write,
    input  logic             [          1:0] i_risk_word,
    input  logic                             i_risk_active,
    input  logic             [         31:0] i_wdata,
    input  logic             [NUM_PAIRS-1:0] i_struct_pend,
    input  logic             [NUM_PAIRS-1:0] i_drained,
    output logic                             o_accept,
    output logic                             o_refuse,
    output logic                             o_busy,
    output logic                             o_done,
    output logic                             o_refused,
    output epoch_t                           o_written_epoch,
    output epoch_t                           o_epoch,
    output logic             [         31:0] o_risk_rdata,
    output risk_global_cfg_t                 o_risk_gcfg,

    // Token request
    output logic   o_commit_req,
    output epoch_t o_commit_epoch,
    input  logic   i_commit_ack,

    // Stage pulses and the flips they cause
    input  logic i_leg_commit,
    input  logic i_est_commit,
    input  logic i_cmp_commit,
    input  logic i_fsm_commit,
    input  logic i_lim_commit,
    input  logic i_risk_commit,
    output logic o_flip_leg,
    output logic o_flip_est,
    output logic o_flip_cmp,
    output logic o_flip_fsm,
    output logic o_flip_lim
);

  epoch_t commit_epoch_r;
  epoch_t epoch_r;
  logic commit_req_r;
  logic refused_r;
  logic out_leg_r;
  logic out_est_r;
  logic out_cmp_r;
  logic out_fsm_r;
  logic out_lim_r;
  logic out_risk_r;
  logic [5:0] outstanding;
  logic [5:0] pulses;
  logic commit_accept;
  logic commit_refuse;
  logic commit_done;
  logic flip_risk;
  logic flip_lim;

  risk_global_cfg_t risk_active_r;
  risk_global_cfg_t risk_shadow_r;
  risk_global_cfg_t risk_merged;
  risk_global_cfg_t risk_view;

  // ---------------------------------------------------------------------------
  // Commit
  // ---------------------------------------------------------------------------
  assign commit_refuse = i_commit_write && |(i_struct_pend & ~i_drained);
  assign commit_accept = i_commit_write && !(|(i_struct_pend & ~i_drained));

  assign o_flip_leg = i_leg_commit && out_leg_r;
  assign o_flip_est = i_est_commit && out_est_r;
  assign o_flip_cmp = i_cmp_commit && out_cmp_r;
  assign o_flip_fsm = i_fsm_commit && out_fsm_r;
  assign flip_lim = i_lim_commit && out_lim_r;
  assign flip_risk = i_risk_commit && out_risk_r;
  assign o_flip_lim = flip_lim;

  // The commit ends with the last outstanding pulse, whatever its stage
  assign outstanding = {out_risk_r, out_lim_r, out_fsm_r, out_cmp_r, out_est_r, out_leg_r};
  assign pulses = {
    i_risk_commit, i_lim_commit, i_fsm_commit, i_cmp_commit, i_est_commit, i_leg_commit
  };
  assign commit_done = (outstanding != '0) && ((outstanding & ~pulses) == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_epoch_r <= '0;
      epoch_r <= '0;
      commit_req_r <= 1'b0;
      refused_r <= 1'b0;
      out_leg_r <= 1'b0;
      out_est_r <= 1'b0;
      out_cmp_r <= 1'b0;
      out_fsm_r <= 1'b0;
      out_lim_r <= 1'b0;
      out_risk_r <= 1'b0;
    end else begin
      if (i_commit_write) begin
        commit_epoch_r <= i_wdata[EPOCH_W-1:0];
        refused_r <= commit_refuse;
      end
      if (commit_accept) begin
        commit_req_r <= 1'b1;
        out_leg_r <= 1'b1;
        out_est_r <= 1'b1;
        out_cmp_r <= 1'b1;
        out_fsm_r <= 1'b1;
        out_lim_r <= 1'b1;
        out_risk_r <= 1'b1;
      end else begin
        if (i_commit_ack) commit_req_r <= 1'b0;
        if (i_leg_commit) out_leg_r <= 1'b0;
        if (i_est_commit) out_est_r <= 1'b0;
        if (i_cmp_commit) out_cmp_r <= 1'b0;
        if (i_fsm_commit) out_fsm_r <= 1'b0;
        if (i_lim_commit) out_lim_r <= 1'b0;
        if (i_risk_commit) out_risk_r <= 1'b0;
      end
      if (flip_risk) begin
        epoch_r <= commit_epoch_r;
      end
    end
  end

  assign o_accept = commit_accept;
  assign o_refuse = commit_refuse;
  assign o_busy = outstanding != '0;
  assign o_done = commit_done;
  assign o_refused = refused_r;
  assign o_written_epoch = commit_epoch_r;
  assign o_epoch = epoch_r;
  assign o_commit_req = commit_req_r;
  assign o_commit_epoch = commit_epoch_r;

  // ---------------------------------------------------------------------------
  // Global risk values, banked in flops
  // ---------------------------------------------------------------------------
  // The active values sit in their own flops and a commit copies the shadow
  // over them, so o_risk_gcfg comes straight from flops into the pair FSM's
  // decision register with no bank select in front. The shadow therefore
  // always holds what the next commit makes active, and equals the active
  // values until it is written, so it needs no pending flag. They switch on
  // the limit pulse, with the limit and bucket tables, so a decision carries
  // all its risk values from one epoch.
  assign risk_view = i_risk_active ? risk_active_r : risk_shadow_r;

  always_comb begin
    risk_merged = risk_shadow_r;
    case (i_risk_word)
      2'(RISK_BAND): risk_merged.band = i_wdata;
      2'(RISK_MAX_QTY): risk_merged.max_qty = i_wdata[QTY_W-1:0];
      2'(RISK_GROSS_LIMIT): risk_merged.gross_limit = i_wdata;
      2'(RISK_BUCKET): begin
        risk_merged.bucket.rate  = i_wdata[15:0];
        risk_merged.bucket.burst = i_wdata[BUCKET_BURST_LSB+:16];
      end
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      risk_active_r <= '0;
      risk_shadow_r <= '0;
    end else if (flip_lim) begin
      risk_active_r <= risk_shadow_r;
    end else if (i_risk_write) begin
      risk_shadow_r <= risk_merged;
    end
  end

  always_comb begin
    o_risk_rdata = '0;
    case (i_risk_word)
      2'(RISK_BAND): o_risk_rdata = risk_view.band;
      2'(RISK_MAX_QTY): o_risk_rdata[QTY_W-1:0] = risk_view.max_qty;
      2'(RISK_GROSS_LIMIT): o_risk_rdata = risk_view.gross_limit;
      2'(RISK_BUCKET): o_risk_rdata = {risk_view.bucket.burst, risk_view.bucket.rate};
      default: o_risk_rdata = '0;
    endcase
  end

  assign o_risk_gcfg = risk_active_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_commit_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_commit_req && !i_commit_ack |=> o_commit_req && $stable(
      o_commit_epoch
  ));

  a_commit_ack_with_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit_ack |-> o_commit_req);

  a_stage_commit_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_leg_commit || out_leg_r) && (!i_est_commit || out_est_r) &&
      (!i_cmp_commit || out_cmp_r) && (!i_fsm_commit || out_fsm_r) &&
      (!i_lim_commit || out_lim_r) && (!i_risk_commit || out_risk_r));

  a_epoch_before_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit_done |-> flip_risk || !out_risk_r);

  a_risk_shadow_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      flip_lim
  ) |-> risk_shadow_r == risk_active_r);

  a_no_risk_write_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_risk_write |-> !o_busy);

  a_write_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_commit_write && i_risk_write));
`endif

endmodule

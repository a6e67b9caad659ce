// Stage-integrity monitor. Every stage event is stamped at push in its own
// timestamping FIFO, which delays it so that all stages line up by timestamp.
// The aligned events go out on o_chk and into eight banks by tag, where each
// trigger's stages are checked against the map and windows and a scan finds
// triggers past their deadline. The first violation is latched for software
// and every violation cycle requests the kill switch.
module ut_integrity_mon
  import ut_pkg::*;
  import ut_mon_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  stage_ev_t  [NUM_STAGES-1:0] i_ev,
    input  logic                        i_ord_stall,
    input  mon_cfg_t                    i_cfg,
    input  logic                        i_cause_clr,
    output mon_cause_t                  o_cause,
    output logic                        o_kill_req,
    output logic                        o_vio,
    output logic       [      TS_W-1:0] o_now,
    output stage_chk_t [NUM_STAGES-1:0] o_chk,
    output logic       [      TS_W-1:0] o_chk_through
);

  localparam int unsigned HI_W = TS_W - MTS_W;

  // Timestamp and aligned time
  logic [TS_W-1:0] now_r;
  logic [TS_W-1:0] aligned_r;
  logic aligned_on_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r        <= '0;
      aligned_r    <= '0;
      aligned_on_r <= 1'b0;
    end else begin
      now_r <= now_r + 1'b1;
      if (now_r == TS_W'(CHK_DELAY - 1)) begin
        aligned_on_r <= 1'b1;
      end
      if (aligned_on_r) begin
        aligned_r <= aligned_r + 1'b1;
      end
    end
  end

  // Timestamping FIFOs
  stage_ev_t [NUM_STAGES-1:0] al_ev;
  mts_t al_ts[NUM_STAGES];

  for (genvar s = 0; s < NUM_STAGES; s++) begin : g_stage
    ut_mon_ts_fifo #(
        .TAP(STAGE_TAP[s])
    ) u_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_ev   (i_ev[s]),
        .i_now  (now_r[MTS_W-1:0]),
        .o_ev   (al_ev[s]),
        .o_ts   (al_ts[s])
    );
  end

  always_comb begin
    for (int s = 0; s < NUM_STAGES; s++) begin
      o_chk[s].valid = al_ev[s].valid;
      o_chk[s].tag   = al_ev[s].tag;
      o_chk[s].lane  = al_ev[s].lane;
      o_chk[s].last  = al_ev[s].last;
      o_chk[s].ts    = aligned_r;
    end
  end

  // Order port stalls, delayed to the aligned time. stall_age_prev_r holds the
  // cycles from the last stall to the timestamp before the aligned one.
  logic [CHK_DELAY-1:0] stall_r;
  logic stall_aligned;
  mts_t stall_age_prev_r;

  assign stall_aligned = stall_r[CHK_DELAY-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stall_r          <= '0;
      stall_age_prev_r <= MTS_SAT;
    end else begin
      stall_r <= {stall_r[CHK_DELAY-2:0], i_ord_stall};
      if (stall_aligned) begin
        stall_age_prev_r <= '0;
      end else if (stall_age_prev_r != MTS_SAT) begin
        stall_age_prev_r <= stall_age_prev_r + 1'b1;
      end
    end
  end

  // Deadline limits, rebuilt from the map and windows in a sweep of 16
  // cycles that takes one following stage a cycle. Configuration changes
  // rarely, and one compare a cycle keeps the path short where a max tree
  // over eleven windows did not fit. Reset starts from the limits of the
  // reset configuration, which the configuration unit drives after reset.
  localparam int unsigned SWEEP_W = 4;

  logic [SWEEP_W-1:0] sweep;
  stage_e sweep_stage;
  logic [NUM_STAGES-1:0] sweep_prev_ok;
  logic [MON_WIN_W-1:0] sweep_max;
  dl_table_t dl_acc_r;
  dl_table_t dl_r;

  assign sweep = now_r[SWEEP_W-1:0];
  assign sweep_stage = stage_e'(sweep);

  always_comb begin
    sweep_prev_ok = '0;
    sweep_max = '0;
    for (int q = 1; q < NUM_STAGES; q++) begin
      if (sweep == SWEEP_W'(q)) begin
        sweep_prev_ok = i_cfg.map[q].prev_ok;
        sweep_max = i_cfg.win[q].max;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dl_acc_r <= '0;
      dl_r     <= DL_RESET;
    end else begin
      for (int p = 0; p < NUM_STAGES; p++) begin
        if (sweep == '0) begin
          dl_acc_r[p] <= '0;
        end else if (sweep_prev_ok[p]) begin
          if (port_stage(sweep_stage)) begin
            dl_acc_r[p].has_p <= 1'b1;
            if (sweep_max > dl_acc_r[p].max_p) dl_acc_r[p].max_p <= sweep_max;
          end else begin
            dl_acc_r[p].has_n <= 1'b1;
            if (sweep_max > dl_acc_r[p].max_n) dl_acc_r[p].max_n <= sweep_max;
          end
        end
      end
      if (sweep == '1) begin
        dl_r <= dl_acc_r;
      end
    end
  end

  // Bank entries, one per bank and aligned cycle
  logic [NUM_BANKS-1:0] bank_push;
  qentry_t bank_entry[NUM_BANKS];

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_entry[b]                = '0;
      bank_entry[b].stall_age_prev = stall_age_prev_r;
      bank_entry[b].stall          = stall_aligned;
      for (int s = NUM_STAGES - 1; s >= 0; s--) begin
        bank_entry[b].ev[s].row  = al_ev[s].tag[MSG_TAG_W-1:BANK_W];
        bank_entry[b].ev[s].lane = (s < NUM_MSG_STAGES) ? '0 : al_ev[s].lane;
        bank_entry[b].ev[s].last = al_ev[s].last;
        if (al_ev[s].valid && (al_ev[s].tag[BANK_W-1:0] == bank_t'(b))) begin
          bank_entry[b].mask[s] = 1'b1;
          bank_entry[b].ts      = al_ts[s];
        end
      end
      bank_push[b] = (bank_entry[b].mask != '0);
    end
  end

  // Banks
  bank_vio_t fifo_vio [NUM_BANKS];
  bank_vio_t chk_vio_a[NUM_BANKS];
  bank_vio_t chk_vio_b[NUM_BANKS];
  bank_vio_t scan_vio [NUM_BANKS];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    ut_mon_bank u_bank (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_push          (bank_push[b]),
        .i_entry         (bank_entry[b]),
        .i_idle_time     (aligned_r[MTS_W-1:0] - 1'b1),
        .i_idle_stall_age(stall_age_prev_r),
        .i_scan_row      (now_r[ROW_W-1:0]),
        .i_map           (i_cfg.map),
        .i_win           (i_cfg.win),
        .i_dl            (dl_r),
        .o_fifo_vio      (fifo_vio[b]),
        .o_chk_vio_a     (chk_vio_a[b]),
        .o_chk_vio_b     (chk_vio_b[b]),
        .o_scan_vio      (scan_vio[b])
    );
  end

  // Merge: bank 0 first, and in a bank the dropped entry, the older check, the
  // younger check, then the scan
  bank_vio_t first;
  bank_t first_bank;

  always_comb begin
    first = '0;
    first_bank = '0;
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (scan_vio[b].valid) begin
        first = scan_vio[b];
        first_bank = bank_t'(b);
      end
      if (chk_vio_b[b].valid) begin
        first = chk_vio_b[b];
        first_bank = bank_t'(b);
      end
      if (chk_vio_a[b].valid) begin
        first = chk_vio_a[b];
        first_bank = bank_t'(b);
      end
      if (fifo_vio[b].valid) begin
        first = fifo_vio[b];
        first_bank = bank_t'(b);
      end
    end
  end

  // Full timestamps from the 17-bit ones, which are never 2**17 cycles old
  logic [HI_W-1:0] now_hi;
  logic [HI_W-1:0] now_hi_prev;

  assign now_hi      = now_r[TS_W-1:MTS_W];
  assign now_hi_prev = now_hi - 1'b1;

  function automatic logic [TS_W-1:0] rebuild(mts_t value);
    return {(value > now_r[MTS_W-1:0]) ? now_hi_prev : now_hi, value};
  endfunction

  mon_cause_t new_cause;

  always_comb begin
    new_cause          = '0;
    new_cause.valid    = 1'b1;
    new_cause.kind     = first.kind;
    new_cause.stage    = first.stage;
    new_cause.tag      = {first.row, first_bank};
    new_cause.lane     = first.lane;
    new_cause.ts_prev  = first.no_prev ? '0 : rebuild(first.ts_prev);
    new_cause.ts_event = rebuild(first.ts_event);
  end

  // Violation, kill request and cause
  logic vio_r;
  mon_cause_t cause_r;
  logic raise;

  assign raise = first.valid && i_cfg.enable;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vio_r   <= 1'b0;
      cause_r <= '0;
    end else begin
      vio_r <= raise;
      if (raise && (!cause_r.valid || i_cause_clr)) begin
        cause_r <= new_cause;
      end else if (i_cause_clr) begin
        cause_r <= '0;
      end
    end
  end

  assign o_vio         = vio_r;
  assign o_kill_req    = vio_r;
  assign o_cause       = cause_r;
  assign o_now         = now_r;
  assign o_chk_through = aligned_r;

`ifndef SYNTHESIS
  logic [NUM_STAGES-1:0] ts_agree;

  always_comb begin
    for (int s = 0; s < NUM_STAGES; s++) begin
      ts_agree[s] = (al_ts[s] == aligned_r[MTS_W-1:0]);
    end
  end

  a_stamp_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) now_r >= TS_W'(CHK_DELAY) |-> &ts_agree)
  else $error("ut_integrity_mon: stage timestamps disagree with the aligned time");

  a_vio_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vio |-> $past(i_cfg.enable))
  else $error("ut_integrity_mon: violation raised while disabled");

  a_cause_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      cause_r.valid
  ) && !$past(
      i_cause_clr
  ) |-> cause_r == $past(
      cause_r
  ))
  else $error("ut_integrity_mon: latched cause overwritten without a clear");

  a_cause_with_vio :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && cause_r.valid && !$past(
      cause_r.valid
  ) |-> o_vio)
  else $error("ut_integrity_mon: cause latched without a violation");

  a_stall_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_ord_stall))
  else $error("ut_integrity_mon: order port stall unknown");
`endif

endmodule

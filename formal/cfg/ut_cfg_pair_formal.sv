// Formal harness of the banked pair and limit tables at production size,
// flipped by the commit sequencer itself. The environment issues COMMIT
// writes and table accesses as ut_cfg does: a COMMIT write comes only while
// no access is in flight and no commit is busy, and an access only while no
// commit is busy. The pair tables' pulses come in pipeline order, where two
// may come in one cycle, and risk's pulse comes at any time. Global risk
// value writes come as software accesses do. One pair entry and one limit
// slot, free but fixed, are followed down to their data.
module ut_cfg_pair_formal
  import ut_pkg::*;
  import ut_reg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Free stage reads
    input logic  [4:0] i_rd_en,
    input pair_t [4:0] i_rd_pair,

    // Free COMMIT writes, drain flags and stage pulses (fan-out, estimator,
    // comparators, pair FSM, limits and buckets, risk)
    input logic                 i_commit_write,
    input logic [         31:0] i_commit_wdata,
    input logic [NUM_PAIRS-1:0] i_drained,
    input logic                 i_commit_ack,
    input logic [          5:0] i_pulse,
    input logic                 i_struct_clear,

    // Free global risk value writes
    input logic       i_risk_write,
    input logic [1:0] i_risk_word,

    // Free software accesses
    input logic              i_sw_valid,
    input logic              i_sw_write,
    input logic              i_sw_active,
    input pair_t             i_sw_pair,
    input pair_word_t        i_sw_word,
    input logic       [31:0] i_sw_wdata,

    // Free limit table accesses and stage reads
    input logic                       i_lim_sw_valid,
    input logic                       i_lim_sw_write,
    input logic                       i_lim_sw_active,
    input slot_t                      i_lim_sw_slot,
    input inst_limit_t                i_lim_sw_wdata,
    input logic                       i_lim_rd_en,
    input slot_t       [NUM_LEGS-1:0] i_lim_rd_slot,

    // Entry and slot under watch, fixed after the first cycle
    input pair_t i_watch_pair,
    input slot_t i_watch_slot
);

  localparam int unsigned TABLES = 5;
  localparam int unsigned PULSES = 6;

  // Reset in the first cycle
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // Commit sequencer, whose pulses flip the tables and whose busy holds
  // software off
  logic [TABLES-1:0] out_r;
  logic [TABLES-1:0] flip;
  logic commit_busy;
  logic commit_done;
  logic [NUM_PAIRS-1:0] structural;
  /* verilator lint_off UNUSEDSIGNAL */
  logic commit_accept;
  logic commit_refuse;
  logic commit_refused;
  epoch_t written_epoch;
  epoch_t epoch;
  logic [31:0] risk_rdata;
  risk_global_cfg_t risk_gcfg;
  logic commit_req;
  epoch_t commit_epoch;
  /* verilator lint_on UNUSEDSIGNAL */

  ut_cfg_commit u_commit (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_commit_write (i_commit_write),
      .i_risk_write   (i_risk_write),
      .i_risk_word    (i_risk_word),
      .i_risk_active  (1'b0),
      .i_wdata        (i_commit_wdata),
      .i_struct_pend  (structural),
      .i_drained      (i_drained),
      .o_accept       (commit_accept),
      .o_refuse       (commit_refuse),
      .o_busy         (commit_busy),
      .o_done         (commit_done),
      .o_refused      (commit_refused),
      .o_written_epoch(written_epoch),
      .o_epoch        (epoch),
      .o_risk_rdata   (risk_rdata),
      .o_risk_gcfg    (risk_gcfg),
      .o_commit_req   (commit_req),
      .o_commit_epoch (commit_epoch),
      .i_commit_ack   (i_commit_ack),
      .i_leg_commit   (i_pulse[0]),
      .i_est_commit   (i_pulse[1]),
      .i_cmp_commit   (i_pulse[2]),
      .i_fsm_commit   (i_pulse[3]),
      .i_lim_commit   (i_pulse[4]),
      .i_risk_commit  (i_pulse[5]),
      .o_flip_leg     (flip[0]),
      .o_flip_est     (flip[1]),
      .o_flip_cmp     (flip[2]),
      .o_flip_fsm     (flip[3]),
      .o_flip_lim     (flip[4])
  );

  assign out_r = {
    u_commit.out_lim_r,
    u_commit.out_fsm_r,
    u_commit.out_cmp_r,
    u_commit.out_est_r,
    u_commit.out_leg_r
  };

  // Software access in flight
  logic busy_r;
  logic sw_done;
  logic init_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else begin
      if (i_sw_valid) begin
        busy_r <= 1'b1;
      end else if (sw_done) begin
        busy_r <= 1'b0;
      end
    end
  end

  // Each table's pulse comes no earlier than the earlier tables' pulses
  logic [TABLES-1:0] pulse_early;

  always_comb begin
    for (int t = 0; t < TABLES; t++) begin
      pulse_early[t] = flip[t] && ((out_r & ~i_pulse[TABLES-1:0] & ((TABLES'(1) << t) - 1'b1)) != '0);
    end
  end

  // Limit access in flight, and the watched entry and slot of the cycle
  // before
  logic lim_busy_r;
  logic lim_init_done;
  pair_t watch_pair_q_r;
  slot_t watch_slot_q_r;

  // The watched words of every copy
  leg_cfg_t [1:0] leg_mem;
  est_cfg_t [1:0] est_mem;
  fsm_cfg_t [1:0] fsm_mem;
  pair_rec_t [1:0] soft_mem;
  inst_limit_t [NUM_LEGS:0][1:0] lim_mem;

  // The structural flags clear a cycle after an accepted commit, as in ut_cfg
  logic accept_q_r;

  always_ff @(posedge i_clk) begin
    accept_q_r <= i_rst_n && commit_accept;
  end

  always_ff @(posedge i_clk) begin
    lim_busy_r <= i_rst_n && i_lim_sw_valid;
    watch_pair_q_r <= i_watch_pair;
    watch_slot_q_r <= i_watch_slot;
  end

  always_comb begin
`ifdef AFTER_INIT
    // Start from the state that the walks leave, because the walks alone
    // take more cycles than a bounded run can afford
    if (first_r) begin
      assume (i_rst_n && u_dut.init_done_r && (u_dut.state_r == 3'd0) && !u_dut.done_r);
      assume ((u_dut.sel_r == '0) && (u_dut.pend_r == '0) && (u_dut.struct_r == '0));
      assume (!commit_busy && !u_commit.commit_req_r && !busy_r && !u_props.running_r);
      assume (u_limit.init_done_r && (u_limit.sel_r == '0) && (u_limit.pend_r == '0) && !lim_busy_r);
      assume ((u_entry.act_r == '0) && (u_entry.shd_r == '0) && (u_entry.pend_r == '0));
      assume (!u_entry.struct_r && !accept_q_r);
      assume ((u_entry.lim_act_r == '0) && (u_entry.lim_shd_r == '0) && !u_entry.lim_pend_r);
      assume ((leg_mem == '0) && (est_mem == '0) && (fsm_mem == '0) && (soft_mem == '0));
      assume (lim_mem == '0);
      assume ((u_entry.read_q_r == '0) && (u_entry.lim_read_q_r == '0) && !u_entry.lim_read_r);
      assume (!u_limit.done_r);
    end
`else
    if (first_r) begin
      assume (!i_rst_n);
    end
`endif
    if (!first_r) begin
      assume ((i_watch_pair == watch_pair_q_r) && (i_watch_slot == watch_slot_q_r));
    end
    for (int b = 0; b < 2; b++) begin
      assume (u_dut.u_leg_ram.watch_addr_r[b] == {1'(b), i_watch_pair});
      assume (u_dut.u_est_ram.watch_addr_r[b] == {1'(b), i_watch_pair});
      assume (u_dut.u_cmp_ram.watch_addr_r[b] == {1'(b), i_watch_pair});
      assume (u_dut.u_fsm_ram.watch_addr_r[b] == {1'(b), i_watch_pair});
      assume (u_dut.u_bkt_ram.watch_addr_r[b] == {1'(b), i_watch_pair});
      assume (u_dut.u_soft_ram.watch_addr_r[b] == {1'(b), i_watch_pair});
      assume (u_limit.g_stage[0].u_stage_ram.watch_addr_r[b] == {1'(b), i_watch_slot});
      assume (u_limit.g_stage[1].u_stage_ram.watch_addr_r[b] == {1'(b), i_watch_slot});
      assume (u_limit.g_stage[2].u_stage_ram.watch_addr_r[b] == {1'(b), i_watch_slot});
      assume (u_limit.u_soft_ram.watch_addr_r[b] == {1'(b), i_watch_slot});
    end
    if (!i_rst_n) begin
      assume (!i_sw_valid && !i_commit_write && !i_risk_write && (i_rd_en == '0));
      assume (!i_lim_sw_valid && !i_lim_rd_en);
    end
    assume (i_struct_clear == accept_q_r);
    assume (!(i_risk_write && (commit_busy || i_commit_write)));
    assume (pulse_early == '0);
    assume (!(i_commit_write && (commit_busy || (busy_r && !sw_done) || i_sw_valid || !init_done ||
                                 !lim_init_done || i_lim_sw_valid)));
    assume (!(i_sw_valid && ((busy_r && !sw_done) || !init_done || commit_busy || i_lim_sw_valid ||
                             lim_busy_r)));
    assume (!(i_lim_sw_valid && ((busy_r && !sw_done) || !lim_init_done || commit_busy ||
                                 lim_busy_r)));
    assume (!((i_rd_en != '0) && !init_done));
    assume (!(i_lim_rd_en && !lim_init_done));
  end

  // Unit under proof
  leg_cfg_t leg_data;
  est_cfg_t est_data;
  cmp_cfg_t cmp_data;
  fsm_cfg_t fsm_data;
  bucket_cfg_t bkt_data;
  logic [31:0] sw_rdata;

  ut_cfg_pair u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_leg_rd_en   (i_rd_en[0]),
      .i_leg_rd_pair (i_rd_pair[0]),
      .o_leg_rd_data (leg_data),
      .i_est_rd_en   (i_rd_en[1]),
      .i_est_rd_pair (i_rd_pair[1]),
      .o_est_rd_data (est_data),
      .i_cmp_rd_en   (i_rd_en[2]),
      .i_cmp_rd_pair (i_rd_pair[2]),
      .o_cmp_rd_data (cmp_data),
      .i_fsm_rd_en   (i_rd_en[3]),
      .i_fsm_rd_pair (i_rd_pair[3]),
      .o_fsm_rd_data (fsm_data),
      .i_bkt_rd_en   (i_rd_en[4]),
      .i_bkt_rd_pair (i_rd_pair[4]),
      .o_bkt_rd_data (bkt_data),
      .i_flip_leg    (flip[0]),
      .i_flip_est    (flip[1]),
      .i_flip_cmp    (flip[2]),
      .i_flip_fsm    (flip[3]),
      .i_flip_bkt    (flip[4]),
      .o_struct      (structural),
      .i_struct_clear(i_struct_clear),
      .i_sw_valid    (i_sw_valid),
      .i_sw_write    (i_sw_write),
      .i_sw_active   (i_sw_active),
      .i_sw_pair     (i_sw_pair),
      .i_sw_word     (i_sw_word),
      .i_sw_wdata    (i_sw_wdata),
      .o_sw_done     (sw_done),
      .o_sw_rdata    (sw_rdata),
      .o_init_done   (init_done)
  );

  // Stage reads against table writes, at the RAM ports
  logic [TABLES-1:0] collide;

  assign collide[0] = u_dut.u_leg_ram.i_wen && u_dut.u_leg_ram.i_ren &&
                      (u_dut.u_leg_ram.i_waddr == u_dut.u_leg_ram.i_raddr);
  assign collide[1] = u_dut.u_est_ram.i_wen && u_dut.u_est_ram.i_ren &&
                      (u_dut.u_est_ram.i_waddr == u_dut.u_est_ram.i_raddr);
  assign collide[2] = u_dut.u_cmp_ram.i_wen && u_dut.u_cmp_ram.i_ren &&
                      (u_dut.u_cmp_ram.i_waddr == u_dut.u_cmp_ram.i_raddr);
  assign collide[3] = u_dut.u_fsm_ram.i_wen && u_dut.u_fsm_ram.i_ren &&
                      (u_dut.u_fsm_ram.i_waddr == u_dut.u_fsm_ram.i_raddr);
  assign collide[4] = u_dut.u_bkt_ram.i_wen && u_dut.u_bkt_ram.i_ren &&
                      (u_dut.u_bkt_ram.i_waddr == u_dut.u_bkt_ram.i_raddr);

  // Properties (S_IDLE is 0)
  ut_cfg_pair_props u_props (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_out        (out_r),
      .i_flip       (flip),
      .i_sel        (u_dut.sel_r),
      .i_pend       (u_dut.pend_r),
      .i_idle       (u_dut.state_r == 3'd0),
      .i_init_done  (init_done),
      .i_collide    (collide),
      .i_gcfg       (risk_gcfg),
      .i_gcfg_shadow(u_commit.risk_shadow_r)
  );

  // Limit table, flipped with the bucket table
  inst_limit_t [NUM_LEGS-1:0] lim_data;
  logic lim_sw_done;
  inst_limit_t lim_sw_rdata;

  ut_cfg_limit u_limit (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rd_en    (i_lim_rd_en),
      .i_rd_slot  (i_lim_rd_slot),
      .o_rd_data  (lim_data),
      .i_flip     (flip[4]),
      .i_sw_valid (i_lim_sw_valid),
      .i_sw_write (i_lim_sw_write),
      .i_sw_active(i_lim_sw_active),
      .i_sw_slot  (i_lim_sw_slot),
      .i_sw_wdata (i_lim_sw_wdata),
      .o_sw_done  (lim_sw_done),
      .o_sw_rdata (lim_sw_rdata),
      .o_init_done(lim_init_done)
  );

  // The watched entry and slot in both banks of every copy. The RAM
  // stand-ins keep word b at the address of bank b.
  always_comb begin
    leg_mem = u_dut.u_leg_ram.word_r;
    est_mem = u_dut.u_est_ram.word_r;
    fsm_mem = u_dut.u_fsm_ram.word_r;
    soft_mem = u_dut.u_soft_ram.word_r;
    lim_mem[0] = u_limit.g_stage[0].u_stage_ram.word_r;
    lim_mem[1] = u_limit.g_stage[1].u_stage_ram.word_r;
    lim_mem[2] = u_limit.g_stage[2].u_stage_ram.word_r;
    lim_mem[3] = u_limit.u_soft_ram.word_r;
  end

  // Data of the watched entry and slot (S_WR is 5)
  ut_cfg_entry_props u_entry (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_pair(i_watch_pair),
      .i_slot(i_watch_slot),
      .i_sw_valid(i_sw_valid),
      .i_sw_write(i_sw_write),
      .i_sw_active(i_sw_active),
      .i_sw_pair(i_sw_pair),
      .i_sw_word(i_sw_word),
      .i_sw_wdata(i_sw_wdata),
      .i_sw_done(sw_done),
      .i_sw_rdata(sw_rdata),
      .i_struct(structural[i_watch_pair]),
      .i_struct_clear(i_struct_clear),
      .i_commit_accept(commit_accept),
      .i_drained(i_drained[i_watch_pair]),
      .i_land(u_dut.state_r == 3'd5),
      .i_flip(flip),
      .i_sel({
        u_dut.sel_r[4][i_watch_pair],
        u_dut.sel_r[3][i_watch_pair],
        u_dut.sel_r[2][i_watch_pair],
        u_dut.sel_r[1][i_watch_pair],
        u_dut.sel_r[0][i_watch_pair]
      }),
      .i_pend({
        u_dut.pend_r[4][i_watch_pair],
        u_dut.pend_r[3][i_watch_pair],
        u_dut.pend_r[2][i_watch_pair],
        u_dut.pend_r[1][i_watch_pair],
        u_dut.pend_r[0][i_watch_pair]
      }),
      .i_init_done(init_done),
      .i_walk(u_dut.walk_r),
      .i_rd_en(i_rd_en),
      .i_rd_pair(i_rd_pair),
      .i_leg_data(leg_data),
      .i_est_data(est_data),
      .i_fsm_data(fsm_data),
      .i_leg_mem(leg_mem),
      .i_est_mem(est_mem),
      .i_fsm_mem(fsm_mem),
      .i_soft_mem(soft_mem),
      .i_lim_sw_valid(i_lim_sw_valid),
      .i_lim_sw_write(i_lim_sw_write),
      .i_lim_sw_active(i_lim_sw_active),
      .i_lim_sw_slot(i_lim_sw_slot),
      .i_lim_sw_wdata(i_lim_sw_wdata),
      .i_lim_sw_done(lim_sw_done),
      .i_lim_sw_rdata(lim_sw_rdata),
      .i_lim_flip(flip[4]),
      .i_lim_sel(u_limit.sel_r[i_watch_slot]),
      .i_lim_pend(u_limit.pend_r[i_watch_slot]),
      .i_lim_init_done(lim_init_done),
      .i_lim_walk(u_limit.walk_r),
      .i_lim_rd_en(i_lim_rd_en),
      .i_lim_rd_slot(i_lim_rd_slot),
      .i_lim_rd_data(lim_data),
      .i_lim_mem(lim_mem)
  );

  // Lemma on the environment: an access in flight keeps the sequencer busy
  // until its done, which comes with the sequencer back in S_IDLE, and the
  // sequencer stays within its six states
  e_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((busy_r && !init_done) || (busy_r != ((u_dut.state_r != 3'd0) || u_dut.done_r)) ||
        (u_dut.done_r && (u_dut.state_r != 3'd0)) || (u_dut.state_r > 3'd5)));

  // Lemmas on the watched entry's access in flight: the unit works on the
  // request the model captured until its done, the software copy's reads
  // bring the model's active and shadow entries, only a write gets past
  // S_SHD, and its record holds the model's merge, with the signs derived
  // from S_RND on, and the generation and structural flag too (S_MUL 3,
  // S_RND 4, S_WR 5)
  typedef struct packed {
    logic enable;
    logic weighted;
    logic basket;
    slot_t slot_a;
    slot_t slot_b;
    slot_t slot_c;
    logic [BETA_W-1:0] beta;
    logic [BETA_W-1:0] beta_c;
    qty_t size;
    gen_t gen;
  } entry_fields_t;

  function automatic logic entry_match(pair_rec_t rec, entry_fields_t entry);
    return (rec.leg.enable == entry.enable) && (rec.leg.weighted == entry.weighted) &&
        (rec.leg.basket == entry.basket) && (rec.leg.slot_a == entry.slot_a) &&
        (rec.leg.slot_b == entry.slot_b) && (rec.leg.slot_c == entry.slot_c) &&
        (rec.est.basket == entry.basket) && (rec.est.beta == entry.beta) &&
        (rec.est.beta_c == entry.beta_c) && (rec.est.gen == entry.gen) &&
        (rec.fsm.basket == entry.basket) && (rec.fsm.qty_a == entry.size) &&
        (rec.fsm.beta_neg == entry.beta[BETA_W-1]) &&
        (rec.fsm.beta_c_neg == entry.beta_c[BETA_W-1]);
  endfunction

  logic watched;
  logic flight;
  logic flight_ok;

  assign watched = (u_dut.state_r != 3'd0) && (u_dut.req_pair_r == i_watch_pair);
  assign flight  = watched && u_dut.req_write_r;

  always_comb begin
    flight_ok = 1'b1;
    if ((u_dut.state_r != 3'd0) || u_dut.done_r) begin
      flight_ok = (u_dut.req_write_r == u_entry.req_write_r) &&
                  (u_dut.req_active_r == u_entry.req_active_r) &&
                  (u_dut.req_pair_r == u_entry.req_pair_r) &&
                  (u_dut.req_word_r == u_entry.req_word_r) &&
                  (u_dut.req_wdata_r == u_entry.req_wdata_r);
    end
    if ((u_dut.state_r >= 3'd3) && !u_dut.req_write_r) flight_ok = 1'b0;

    // Reads of the software copy on the way (S_ACT 1, S_SHD 2)
    if (watched && (u_dut.state_r == 3'd1) && !entry_match(
            u_dut.soft_rdata, entry_fields_t'(u_entry.act_r[0])
        )) begin
      flight_ok = 1'b0;
    end
    if (watched && (u_dut.state_r == 3'd2)) begin
      if (!entry_match(u_dut.act_r, entry_fields_t'(u_entry.act_r[0]))) flight_ok = 1'b0;
      if (u_entry.pend_r[0] && !entry_match(u_dut.soft_rdata, entry_fields_t'(u_entry.shd_r))) begin
        flight_ok = 1'b0;
      end
    end
    if (flight && (u_dut.state_r >= 3'd3)) begin
      if ((u_dut.rec_r.leg.enable != u_entry.merged.enable) ||
          (u_dut.rec_r.leg.weighted != u_entry.merged.weighted) ||
          (u_dut.rec_r.leg.slot_a != u_entry.merged.slot_a) ||
          (u_dut.rec_r.leg.basket != u_entry.merged.basket) ||
          (u_dut.rec_r.leg.slot_b != u_entry.merged.slot_b) ||
          (u_dut.rec_r.leg.slot_c != u_entry.merged.slot_c) ||
          (u_dut.rec_r.est.basket != u_entry.merged.basket) ||
          (u_dut.rec_r.est.beta != u_entry.merged.beta) ||
          (u_dut.rec_r.est.beta_c != u_entry.merged.beta_c) ||
          (u_dut.rec_r.fsm.basket != u_entry.merged.basket) ||
          (u_dut.rec_r.fsm.qty_a != u_entry.merged.size)) begin
        flight_ok = 1'b0;
      end
    end
    if (flight && (u_dut.state_r >= 3'd4)) begin
      if ((u_dut.rec_r.fsm.beta_neg != u_entry.merged.beta[BETA_W-1]) ||
          (u_dut.rec_r.fsm.beta_c_neg != u_entry.merged.beta_c[BETA_W-1]) ||
          (u_dut.rec_r.est.gen != u_entry.merged.gen) ||
          (u_dut.struct_new_r != u_entry.merged_struct)) begin
        flight_ok = 1'b0;
      end
    end
  end

  e_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flight_ok);

  // Lemma on the structural flag: no write runs while a commit is busy, so
  // once the accepted commit has cleared the flag, a cycle after its accept,
  // nothing sets it again until the commit ends
  e_struct_in_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(commit_busy && ((u_dut.state_r != 3'd0) || (!accept_q_r && u_entry.struct_r))));

`ifdef COVER
  // Reachability: a written entry switched by a whole commit, with stage
  // reads in between
  c_written :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      sw_done && (u_dut.pend_r[0] != '0) && !commit_busy);

  c_switched :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      u_props.running_r && u_props.flip_q_r[4] && (u_dut.sel_r[4] != u_props.sel_q_r[4]));

  c_read_between :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rd_en[4] && !out_r[0] && out_r[4] && (u_dut.pend_r[4] != '0)));

  // The global risk values switched by a commit
  c_global_switched :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      u_props.running_r && u_props.flip_q_r[4] && (risk_gcfg != u_props.gcfg_q_r));

  // The watched entry read as a basket by the estimator, and the watched
  // slot's new limit read on leg c's port, each after a commit switched it
  // (both start as zero)
  c_basket_switched :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      u_entry.read_q_r[1] && u_entry.expect_q_r[1].basket);

  // The watched entry read as weighted by the fan-out stage after a commit,
  // and a commit refused over its pending structural change
  c_weighted_switched :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      u_entry.read_q_r[0] && u_entry.expect_q_r[0].weighted);

  c_struct_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      commit_refuse && u_entry.struct_r && !i_drained[i_watch_pair]);

  c_limit_c_switched :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      u_entry.lim_read_q_r[2] && (u_entry.lim_expect_q_r != '0));

  // A commit that risk's pulse does not end, because the limit pulse is
  // still to come
  c_risk_first :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      commit_done && !i_pulse[5] && (u_dut.pend_r[4] != '0));
`endif

endmodule

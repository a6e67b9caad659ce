// Data properties of one watched pair-table entry and one watched limit slot.
// A small model of the register description follows software's writes and
// the commit flips, and every stage read of the entry or slot must return
// what the model holds for that table's active bank. The basket fields are
// followed together with both legs, ENABLE, WEIGHTED, a hedge ratio and the
// size of the pair, so a read that mixes two versions of the wider entry
// fails. The model also derives GEN and STRUCT from the register description,
// and a commit must never go through with a structural change of the entry
// while it is not drained.
module ut_cfg_entry_props
  import ut_pkg::*;
  import ut_reg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Entry and slot under watch, held constant
    input pair_t i_pair,
    input slot_t i_slot,

    // Pair table: software requests and their answers
    input logic              i_sw_valid,
    input logic              i_sw_write,
    input logic              i_sw_active,
    input pair_t             i_sw_pair,
    input pair_word_t        i_sw_word,
    input logic       [31:0] i_sw_wdata,
    input logic              i_sw_done,
    input logic       [31:0] i_sw_rdata,

    // Structural flag of the watched entry, its clear, and the commits
    input logic i_struct,
    input logic i_struct_clear,
    input logic i_commit_accept,
    input logic i_drained,

    // Pair table: the cycle a shadow write reaches the RAMs, the flips, and
    // the watched entry's select and pending bits per table
    input logic       i_land,
    input logic [4:0] i_flip,
    input logic [4:0] i_sel,
    input logic [4:0] i_pend,

    // Pair table: initialisation walk
    input logic            i_init_done,
    input logic [PAIR_W:0] i_walk,

    // Pair table: stage reads
    input logic     [4:0] i_rd_en,
    input pair_t    [4:0] i_rd_pair,
    input leg_cfg_t       i_leg_data,
    input est_cfg_t       i_est_data,
    input fsm_cfg_t       i_fsm_data,

    // Pair table: the watched entry in both banks of each copy
    input leg_cfg_t  [1:0] i_leg_mem,
    input est_cfg_t  [1:0] i_est_mem,
    input fsm_cfg_t  [1:0] i_fsm_mem,
    input pair_rec_t [1:0] i_soft_mem,

    // Limit table: software requests and their answers
    input logic        i_lim_sw_valid,
    input logic        i_lim_sw_write,
    input logic        i_lim_sw_active,
    input slot_t       i_lim_sw_slot,
    input inst_limit_t i_lim_sw_wdata,
    input logic        i_lim_sw_done,
    input inst_limit_t i_lim_sw_rdata,

    // Limit table: flip, the watched slot's select and pending bits, walk
    input logic            i_lim_flip,
    input logic            i_lim_sel,
    input logic            i_lim_pend,
    input logic            i_lim_init_done,
    input logic [SLOT_W:0] i_lim_walk,

    // Limit table: stage reads, one port a leg
    input logic                       i_lim_rd_en,
    input slot_t       [NUM_LEGS-1:0] i_lim_rd_slot,
    input inst_limit_t [NUM_LEGS-1:0] i_lim_rd_data,

    // Limit table: the watched slot in both banks of the stage copies and
    // the software copy
    input inst_limit_t [NUM_LEGS:0][1:0] i_lim_mem
);

  localparam int unsigned TABLES = 5;
  localparam int unsigned T_LEG = 0;
  localparam int unsigned T_EST = 1;
  localparam int unsigned T_FSM = 3;

  // Fields followed per entry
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
  } watch_t;

  function automatic logic leg_match(leg_cfg_t data, watch_t entry);
    return (data.enable == entry.enable) && (data.weighted == entry.weighted) &&
        (data.basket == entry.basket) && (data.slot_a == entry.slot_a) &&
        (data.slot_b == entry.slot_b) && (data.slot_c == entry.slot_c);
  endfunction

  function automatic logic est_match(est_cfg_t data, watch_t entry);
    return (data.basket == entry.basket) && (data.beta == entry.beta) &&
        (data.beta_c == entry.beta_c) && (data.gen == entry.gen);
  endfunction

  function automatic logic fsm_match(fsm_cfg_t data, watch_t entry);
    return (data.basket == entry.basket) && (data.qty_a == entry.size) &&
        (data.beta_neg == entry.beta[BETA_W-1]) && (data.beta_c_neg == entry.beta_c[BETA_W-1]);
  endfunction

  function automatic logic rec_match(pair_rec_t data, watch_t entry);
    return leg_match(data.leg, entry) && est_match(data.est, entry) && fsm_match(data.fsm, entry);
  endfunction

  // Field merge of a shadow write, as the register description gives it
  function automatic watch_t merge(watch_t base, pair_word_t word, logic [31:0] wdata);
    watch_t entry;
    entry = base;
    case (word)
      PW_CTRL: begin
        entry.enable   = wdata[CTRL_ENABLE];
        entry.weighted = wdata[CTRL_WEIGHTED];
      end
      PW_LEGS: begin
        entry.slot_a = wdata[SLOT_W-1:0];
        entry.slot_b = wdata[LEGS_SLOT_B_LSB+:SLOT_W];
      end
      PW_BETA:   entry.beta = wdata[BETA_W-1:0];
      PW_SIZE:   entry.size = wdata[QTY_W-1:0];
      PW_LEG_C: begin
        entry.slot_c = wdata[SLOT_W-1:0];
        entry.basket = wdata[LEG_C_BASKET];
      end
      PW_BETA_C: entry.beta_c = wdata[BETA_W-1:0];
      default:   ;
    endcase
    return entry;
  endfunction

  // STRUCT and GEN, as the register description derives them from the shadow
  // and the active entry
  function automatic logic structural(watch_t shadow, watch_t active);
    return (shadow.slot_a != active.slot_a) || (shadow.slot_b != active.slot_b) ||
        (shadow.beta != active.beta) || (shadow.basket != active.basket) ||
        (shadow.slot_c != active.slot_c) || (shadow.beta_c != active.beta_c) ||
        (shadow.weighted != active.weighted);
  endfunction

  function automatic gen_t derived_gen(watch_t shadow, watch_t active);
    if (structural(shadow, active) || (shadow.enable != active.enable)) return active.gen + 1'b1;
    return active.gen;
  endfunction

  // Read-back of the followed fields in a software read
  function automatic logic word_match(logic [31:0] data, pair_word_t word, watch_t entry,
                                      logic pending, logic structural_flag);
    case (word)
      PW_CTRL:
      return (data[CTRL_ENABLE] == entry.enable) && (data[CTRL_WEIGHTED] == entry.weighted);
      PW_LEGS:
      return (data[SLOT_W-1:0] == entry.slot_a) && (data[LEGS_SLOT_B_LSB+:SLOT_W] == entry.slot_b);
      PW_GEN: return data[GEN_W-1:0] == entry.gen;
      PW_STATE: return (data[STATE_PENDING] == pending) && (data[STATE_STRUCT] == structural_flag);
      PW_BETA: return data[BETA_W-1:0] == entry.beta;
      PW_SIZE: return data[QTY_W-1:0] == entry.size;
      PW_QTY_B: return data[QTY_B_BETA_NEG] == entry.beta[BETA_W-1];
      PW_LEG_C: return (data[SLOT_W-1:0] == entry.slot_c) && (data[LEG_C_BASKET] == entry.basket);
      PW_BETA_C: return data[BETA_W-1:0] == entry.beta_c;
      PW_QTY_C: return data[QTY_C_BETA_C_NEG] == entry.beta_c[BETA_W-1];
      default: return 1'b1;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Model of the watched entry
  // ---------------------------------------------------------------------------
  watch_t [TABLES-1:0] act_r;
  watch_t shd_r;
  logic [TABLES-1:0] pend_r;
  logic req_write_r;
  logic req_active_r;
  pair_t req_pair_r;
  pair_word_t req_word_r;
  logic [31:0] req_wdata_r;
  watch_t base;
  watch_t merged;
  logic merged_struct;
  logic struct_r;
  logic land;

  // Software sees the leg table's bank, which every table shares outside a
  // commit, and accesses never run inside one
  assign base = pend_r[T_LEG] ? shd_r : act_r[T_LEG];
  always_comb begin
    merged = merge(base, req_word_r, req_wdata_r);
    merged.gen = derived_gen(merged, act_r[T_LEG]);
    merged_struct = structural(merged, act_r[T_LEG]);
  end
  assign land = i_land && req_write_r && (req_pair_r == i_pair);

  always_ff @(posedge i_clk) begin
    if (i_sw_valid) begin
      req_write_r  <= i_sw_write;
      req_active_r <= i_sw_active;
      req_pair_r   <= i_sw_pair;
      req_word_r   <= i_sw_word;
      req_wdata_r  <= i_sw_wdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_r  <= '0;
      shd_r  <= '0;
      pend_r <= '0;
    end else if (land) begin
      shd_r  <= merged;
      pend_r <= '1;
    end else begin
      for (int t = 0; t < TABLES; t++) begin
        if (i_flip[t] && pend_r[t]) begin
          act_r[t]  <= shd_r;
          pend_r[t] <= 1'b0;
        end
      end
    end
  end

  // The structural flag is cleared by an accepted commit, a cycle later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_struct_clear) begin
      struct_r <= 1'b0;
    end else if (land) begin
      struct_r <= merged_struct;
    end
  end

  // ---------------------------------------------------------------------------
  // Model of the watched slot
  // ---------------------------------------------------------------------------
  inst_limit_t lim_act_r;
  inst_limit_t lim_shd_r;
  logic lim_pend_r;
  logic lim_read_r;
  logic lim_active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lim_act_r  <= '0;
      lim_shd_r  <= '0;
      lim_pend_r <= 1'b0;
    end else if (i_lim_sw_valid && i_lim_sw_write && i_lim_init_done && (i_lim_sw_slot == i_slot)) begin
      lim_shd_r  <= i_lim_sw_wdata;
      lim_pend_r <= 1'b1;
    end else if (i_lim_flip && lim_pend_r) begin
      lim_act_r  <= lim_shd_r;
      lim_pend_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    lim_read_r   <= i_rst_n && i_lim_sw_valid && !i_lim_sw_write && (i_lim_sw_slot == i_slot);
    lim_active_r <= i_lim_sw_active;
  end

  // ---------------------------------------------------------------------------
  // Stage reads, one cycle back
  // ---------------------------------------------------------------------------
  logic [TABLES-1:0] read_q_r;
  watch_t [TABLES-1:0] expect_q_r;
  logic [NUM_LEGS-1:0] lim_read_q_r;
  inst_limit_t lim_expect_q_r;

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < TABLES; t++) begin
      read_q_r[t] <= i_rst_n && i_init_done && i_rd_en[t] && (i_rd_pair[t] == i_pair);
    end
    for (int l = 0; l < NUM_LEGS; l++) begin
      lim_read_q_r[l] <= i_rst_n && i_lim_init_done && i_lim_rd_en && (i_lim_rd_slot[l] == i_slot);
    end
    expect_q_r <= act_r;
    lim_expect_q_r <= lim_act_r;
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic stage_ok;
  logic sw_ok;
  logic lim_stage_ok;
  logic lim_sw_ok;
  logic banks_ok;
  logic lim_banks_ok;
  logic struct_ok;
  logic refuse_ok;

  always_comb begin
    stage_ok = (!read_q_r[T_LEG] || leg_match(i_leg_data, expect_q_r[T_LEG])) &&
        (!read_q_r[T_EST] || est_match(i_est_data, expect_q_r[T_EST])) &&
        (!read_q_r[T_FSM] || fsm_match(i_fsm_data, expect_q_r[T_FSM]));
    sw_ok = !(i_sw_done && !req_write_r && (req_pair_r == i_pair)) || word_match(
        i_sw_rdata, req_word_r, req_active_r ? act_r[T_LEG] : base, pend_r[T_LEG], struct_r);
    struct_ok = (i_struct == struct_r) && (!struct_r || pend_r[T_LEG]);
    refuse_ok = !(i_commit_accept && struct_r && !i_drained);
    lim_stage_ok = 1'b1;
    for (int l = 0; l < NUM_LEGS; l++) begin
      if (lim_read_q_r[l] && (i_lim_rd_data[l] != lim_expect_q_r)) lim_stage_ok = 1'b0;
    end
    lim_sw_ok = !(i_lim_sw_done && lim_read_r) ||
                (i_lim_sw_rdata == ((lim_active_r || !lim_pend_r) ? lim_act_r : lim_shd_r));
  end

  // Lemmas: the active bank of every copy holds the model's active entry,
  // the other bank its shadow while pending, and the walk leaves zeros
  always_comb begin
    banks_ok = 1'b1;
    if (i_init_done) begin
      if (i_pend != pend_r) banks_ok = 1'b0;
      if (!leg_match(i_leg_mem[i_sel[T_LEG]], act_r[T_LEG])) banks_ok = 1'b0;
      if (!est_match(i_est_mem[i_sel[T_EST]], act_r[T_EST])) banks_ok = 1'b0;
      if (!fsm_match(i_fsm_mem[i_sel[T_FSM]], act_r[T_FSM])) banks_ok = 1'b0;
      if (!rec_match(i_soft_mem[i_sel[T_LEG]], act_r[T_LEG])) banks_ok = 1'b0;
      if (pend_r[T_LEG] && !leg_match(i_leg_mem[!i_sel[T_LEG]], shd_r)) banks_ok = 1'b0;
      if (pend_r[T_EST] && !est_match(i_est_mem[!i_sel[T_EST]], shd_r)) banks_ok = 1'b0;
      if (pend_r[T_FSM] && !fsm_match(i_fsm_mem[!i_sel[T_FSM]], shd_r)) banks_ok = 1'b0;
      if (pend_r[T_LEG] && !rec_match(i_soft_mem[!i_sel[T_LEG]], shd_r)) banks_ok = 1'b0;
    end else begin
      if ((act_r != '0) || (shd_r != '0) || (pend_r != '0) || struct_r) banks_ok = 1'b0;
      if ((i_sel != '0) || (i_pend != '0)) banks_ok = 1'b0;
      for (int b = 0; b < 2; b++) begin
        if ({1'(b), i_pair} < i_walk) begin
          if (!leg_match(
                  i_leg_mem[b], '0
              ) || !est_match(
                  i_est_mem[b], '0
              ) || !fsm_match(
                  i_fsm_mem[b], '0
              ) || !rec_match(
                  i_soft_mem[b], '0
              )) begin
            banks_ok = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    lim_banks_ok = 1'b1;
    for (int c = 0; c <= NUM_LEGS; c++) begin
      if (i_lim_init_done) begin
        if (i_lim_mem[c][i_lim_sel] != lim_act_r) lim_banks_ok = 1'b0;
        if (lim_pend_r && (i_lim_mem[c][!i_lim_sel] != lim_shd_r)) lim_banks_ok = 1'b0;
      end else begin
        for (int b = 0; b < 2; b++) begin
          if (({1'(b), i_slot} < i_lim_walk) && (i_lim_mem[c][b] != '0)) lim_banks_ok = 1'b0;
        end
      end
    end
    if (i_lim_init_done && (i_lim_pend != lim_pend_r)) lim_banks_ok = 1'b0;
    if (!i_lim_init_done && ((lim_act_r != '0) || (lim_shd_r != '0) || lim_pend_r || i_lim_sel ||
                             i_lim_pend)) begin
      lim_banks_ok = 1'b0;
    end
  end

`ifdef FORMAL
  c_entry_stage_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_ok);

  c_entry_sw_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sw_ok);

  c_entry_struct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) struct_ok);

  c_entry_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refuse_ok);

  c_limit_stage_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lim_stage_ok);

  c_limit_sw_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lim_sw_ok);

  // Lemmas
  h_entry_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) banks_ok);

  h_limit_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lim_banks_ok);
`else
  c_entry_stage_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_ok)
  else $error("ut_cfg_entry_props: stage read of pair %0d mixes or misses an epoch", i_pair);

  c_entry_sw_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sw_ok)
  else $error("ut_cfg_entry_props: software read of pair %0d differs from the model", i_pair);

  c_entry_struct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) struct_ok)
  else $error("ut_cfg_entry_props: STRUCT of pair %0d differs from the model", i_pair);

  c_entry_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refuse_ok)
  else
    $error(
        "ut_cfg_entry_props: commit accepted over a structural change of undrained pair %0d", i_pair
    );

  c_limit_stage_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lim_stage_ok)
  else $error("ut_cfg_entry_props: stage read of slot %0d's limit misses its epoch", i_slot);

  c_limit_sw_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lim_sw_ok)
  else $error("ut_cfg_entry_props: software read of slot %0d's limit differs", i_slot);

  // Lemmas
  h_entry_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) banks_ok)
  else $error("ut_cfg_entry_props: pair %0d's banks differ from the model", i_pair);

  h_limit_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lim_banks_ok)
  else $error("ut_cfg_entry_props: slot %0d's limit banks differ from the model", i_slot);

  // Activity, so that a run that never reads a switched entry does not pass
  // quietly
  int unsigned basket_reads = 0;
  int unsigned weighted_reads = 0;
  int unsigned limit_c_reads = 0;

  always_ff @(posedge i_clk) begin
    if (i_rst_n && read_q_r[T_LEG] && expect_q_r[T_LEG].basket) basket_reads++;
    if (i_rst_n && read_q_r[T_LEG] && expect_q_r[T_LEG].weighted) weighted_reads++;
    if (i_rst_n && lim_read_q_r[NUM_LEGS-1] && (lim_expect_q_r != '0)) limit_c_reads++;
  end

  final begin
    $display(
        "ut_cfg_entry_props: pair %0d read %0d times as a basket and %0d times weighted, slot %0d read %0d times on leg c",
        i_pair, basket_reads, weighted_reads, i_slot, limit_c_reads);
    if (basket_reads == 0) $error("ut_cfg_entry_props: pair %0d never read as a basket", i_pair);
    if (weighted_reads == 0) $error("ut_cfg_entry_props: pair %0d never read as weighted", i_pair);
    if (limit_c_reads == 0)
      $error("ut_cfg_entry_props: slot %0d never read with a limit on leg c", i_slot);
  end
`endif

endmodule

// Banked pair parameters, leg c included. Each reading stage has its own 1R1W
// table holding both banks, addressed by that table's select bit, so stage
// reads are served every cycle. A single-port software copy of the whole
// entry serves register reads of both windows and the copy-on-first-write; a
// shadow write reads the active and shadow records, merges the field, derives
// the computed values and then writes the shadow bank of every table at once.
module ut_cfg_pair
  import ut_pkg::*;
  import ut_reg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Stage read ports
    input  logic        i_leg_rd_en,
    input  pair_t       i_leg_rd_pair,
    output leg_cfg_t    o_leg_rd_data,
    input  logic        i_est_rd_en,
    input  pair_t       i_est_rd_pair,
    output est_cfg_t    o_est_rd_data,
    input  logic        i_cmp_rd_en,
    input  pair_t       i_cmp_rd_pair,
    output cmp_cfg_t    o_cmp_rd_data,
    input  logic        i_fsm_rd_en,
    input  pair_t       i_fsm_rd_pair,
    output fsm_cfg_t    o_fsm_rd_data,
    input  logic        i_bkt_rd_en,
    input  pair_t       i_bkt_rd_pair,
    output bucket_cfg_t o_bkt_rd_data,

    // Commit flips, one per reading stage
    input logic i_flip_leg,
    input logic i_flip_est,
    input logic i_flip_cmp,
    input logic i_flip_fsm,
    input logic i_flip_bkt,

    // Structural changes pending
    output logic [NUM_PAIRS-1:0] o_struct,
    input  logic                 i_struct_clear,

    // Software access
    input  logic              i_sw_valid,
    input  logic              i_sw_write,
    input  logic              i_sw_active,
    input  pair_t             i_sw_pair,
    input  pair_word_t        i_sw_word,
    input  logic       [31:0] i_sw_wdata,
    output logic              o_sw_done,
    output logic       [31:0] o_sw_rdata,

    output logic o_init_done
);

  localparam int unsigned DEPTH = 2 * NUM_PAIRS;
  localparam int unsigned ADDR_W = PAIR_W + 1;
  localparam int unsigned REC_W = $bits(pair_rec_t);
  localparam int unsigned PROD_W = QTY_W + BETA_W;
  localparam int unsigned BYTE_W = BETA_W / 2;
  localparam int unsigned NUM_TABLES = 5;

  typedef enum logic [2:0] {
    S_IDLE,
    S_ACT,
    S_SHD,
    S_MUL,
    S_RND,
    S_WR
  } state_e;

  // Table index for the select and pending vectors
  typedef enum int unsigned {
    T_LEG = 0,
    T_EST,
    T_CMP,
    T_FSM,
    T_BKT
  } table_e;

  state_e state_r;
  state_e state_nxt;
  logic [NUM_TABLES-1:0][NUM_PAIRS-1:0] sel_r;
  logic [NUM_TABLES-1:0][NUM_PAIRS-1:0] pend_r;
  logic [NUM_TABLES-1:0] flip;
  logic [NUM_PAIRS-1:0] struct_r;
  logic [ADDR_W-1:0] walk_r;
  logic init_done_r;

  // Request and working registers
  logic req_write_r;
  logic req_active_r;
  pair_t req_pair_r;
  pair_word_t req_word_r;
  logic [31:0] req_wdata_r;
  pair_rec_t act_r;
  pair_rec_t rec_r;
  logic [BETA_W-1:0] beta_abs_r;
  logic [BETA_W-1:0] beta_c_abs_r;
  logic [PROD_W-BYTE_W-1:0] prod_lo_r;
  logic [PROD_W-BYTE_W-1:0] prod_hi_r;
  logic [PROD_W-BYTE_W-1:0] prod_c_lo_r;
  logic [PROD_W-BYTE_W-1:0] prod_c_hi_r;
  logic struct_new_r;
  logic done_r;
  logic [31:0] rdata_r;

  pair_rec_t soft_rdata;
  pair_rec_t base;
  pair_rec_t merged;
  logic struct_differ;
  logic gen_differ;

  logic soft_en;
  logic soft_we;
  logic [ADDR_W-1:0] soft_addr;
  pair_rec_t soft_wdata;
  logic table_we;
  logic [NUM_TABLES-1:0][ADDR_W-1:0] table_waddr;

  assign flip = {i_flip_bkt, i_flip_fsm, i_flip_cmp, i_flip_est, i_flip_leg};

  // Initialisation walk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_r <= '0;
      init_done_r <= 1'b0;
    end else if (!init_done_r) begin
      walk_r <= walk_r + 1'b1;
      if (walk_r == ADDR_W'(DEPTH - 1)) begin
        init_done_r <= 1'b1;
      end
    end
  end

  // Sequencer
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      S_IDLE: if (i_sw_valid) state_nxt = S_ACT;
      S_ACT: state_nxt = S_SHD;
      S_SHD: state_nxt = req_write_r ? S_MUL : S_IDLE;
      S_MUL: state_nxt = S_RND;
      S_RND: state_nxt = S_WR;
      S_WR: state_nxt = S_IDLE;
      default: state_nxt = S_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      done_r  <= 1'b0;
    end else begin
      state_r <= state_nxt;
      done_r  <= ((state_r == S_SHD) && !req_write_r) || (state_r == S_WR);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == S_IDLE && i_sw_valid) begin
      req_write_r  <= i_sw_write;
      req_active_r <= i_sw_active;
      req_pair_r   <= i_sw_pair;
      req_word_r   <= i_sw_word;
      req_wdata_r  <= i_sw_wdata;
    end
  end

  // Software copy: active record, then shadow record
  always_comb begin
    soft_en = 1'b0;
    soft_we = 1'b0;
    soft_addr = walk_r;
    soft_wdata = '0;
    if (!init_done_r) begin
      soft_en = 1'b1;
      soft_we = 1'b1;
    end else if (state_r == S_IDLE && i_sw_valid) begin
      soft_en   = 1'b1;
      soft_addr = {sel_r[T_LEG][i_sw_pair], i_sw_pair};
    end else if (state_r == S_ACT) begin
      soft_en   = 1'b1;
      soft_addr = {!sel_r[T_LEG][req_pair_r], req_pair_r};
    end else if (state_r == S_WR) begin
      soft_en = 1'b1;
      soft_we = 1'b1;
      soft_addr = {!sel_r[T_LEG][req_pair_r], req_pair_r};
      soft_wdata = rec_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == S_ACT) begin
      act_r <= soft_rdata;
    end
  end

  assign base = pend_r[T_LEG][req_pair_r] ? soft_rdata : act_r;

  // Field merge
  always_comb begin
    merged = base;
    case (req_word_r)
      PW_CTRL: begin
        merged.leg.enable   = req_wdata_r[CTRL_ENABLE];
        merged.leg.weighted = req_wdata_r[CTRL_WEIGHTED];
      end
      PW_LEGS: begin
        merged.leg.slot_a = req_wdata_r[SLOT_W-1:0];
        merged.leg.slot_b = req_wdata_r[LEGS_SLOT_B_LSB+:SLOT_W];
      end
      PW_BETA: merged.est.beta = req_wdata_r[BETA_W-1:0];
      PW_K: merged.est.k = req_wdata_r[K_W-1:0];
      PW_THETA: begin
        merged.theta_in  = req_wdata_r[THETA_W-1:0];
        merged.theta_out = req_wdata_r[THETA_OUT_LSB+:THETA_W];
      end
      PW_SIZE: merged.fsm.qty_a = req_wdata_r[QTY_W-1:0];
      PW_HEDGE_TOL: merged.fsm.hedge_tol = req_wdata_r[QTY_W-1:0];
      PW_WARM: merged.est.warm_len = req_wdata_r[WARM_W-1:0];
      PW_COOLDOWN: merged.fsm.cooldown = req_wdata_r[15:0];
      PW_SEED_VAR: merged.est.seed_var = req_wdata_r[SEED_VAR_W-1:0];
      PW_BUCKET: begin
        merged.bkt.rate  = req_wdata_r[15:0];
        merged.bkt.burst = req_wdata_r[BUCKET_BURST_LSB+:16];
      end
      PW_LEG_C: begin
        merged.leg.slot_c = req_wdata_r[SLOT_W-1:0];
        merged.leg.basket = req_wdata_r[LEG_C_BASKET];
        merged.est.basket = req_wdata_r[LEG_C_BASKET];
        merged.fsm.basket = req_wdata_r[LEG_C_BASKET];
      end
      PW_BETA_C: merged.est.beta_c = req_wdata_r[BETA_W-1:0];
      default: merged = base;
    endcase
  end

  // Derived values: thetas squared, signs, generation, then the leg b and c
  // sizes
  assign struct_differ = (rec_r.leg.slot_a != act_r.leg.slot_a) ||
                         (rec_r.leg.slot_b != act_r.leg.slot_b) ||
                         (rec_r.est.beta != act_r.est.beta) ||
                         (rec_r.leg.basket != act_r.leg.basket) ||
                         (rec_r.leg.slot_c != act_r.leg.slot_c) ||
                         (rec_r.est.beta_c != act_r.est.beta_c) ||
                         (rec_r.leg.weighted != act_r.leg.weighted);
  assign gen_differ = struct_differ || (rec_r.leg.enable != act_r.leg.enable);

  // size * |beta| is split into two byte products so that the multiply and
  // the rounding add each fit a cycle. The product stays below 2^39, so the
  // rounding add cannot carry out.
  function automatic qty_t hedge_qty(logic [PROD_W-BYTE_W-1:0] prod_lo,
                                     logic [PROD_W-BYTE_W-1:0] prod_hi);
    logic [PROD_W-1:0] prod;
    logic [PROD_W-BETA_FRAC-1:0] rounded;
    prod = PROD_W'(prod_lo) + (PROD_W'(prod_hi) << BYTE_W);
    rounded = (PROD_W - BETA_FRAC)'((prod + PROD_W'(1 << (BETA_FRAC - 1))) >> BETA_FRAC);
    if (rounded > (PROD_W - BETA_FRAC)'({QTY_W{1'b1}})) begin
      return '1;
    end
    return rounded[QTY_W-1:0];
  endfunction

  always_ff @(posedge i_clk) begin
    case (state_r)
      S_SHD: begin
        rec_r <= merged;
        beta_abs_r <= merged.est.beta[BETA_W-1] ? -merged.est.beta : merged.est.beta;
        beta_c_abs_r <= merged.est.beta_c[BETA_W-1] ? -merged.est.beta_c : merged.est.beta_c;
      end
      S_MUL: begin
        rec_r.cmp.theta_in2 <= THETA2_W'(rec_r.theta_in) * THETA2_W'(rec_r.theta_in);
        rec_r.cmp.theta_out2 <= THETA2_W'(rec_r.theta_out) * THETA2_W'(rec_r.theta_out);
        rec_r.fsm.beta_neg <= rec_r.est.beta[BETA_W-1];
        rec_r.fsm.beta_c_neg <= rec_r.est.beta_c[BETA_W-1];
        rec_r.est.gen <= gen_differ ? act_r.est.gen + 1'b1 : act_r.est.gen;
        struct_new_r <= struct_differ;
        prod_lo_r <= (PROD_W - BYTE_W)'(rec_r.fsm.qty_a) * (PROD_W - BYTE_W)'(beta_abs_r[BYTE_W-1:0]);
        prod_hi_r <= (PROD_W - BYTE_W)'(rec_r.fsm.qty_a) * (PROD_W - BYTE_W)'(beta_abs_r[BETA_W-1:BYTE_W]);
        prod_c_lo_r <= (PROD_W - BYTE_W)'(rec_r.fsm.qty_a) * (PROD_W - BYTE_W)'(beta_c_abs_r[BYTE_W-1:0]);
        prod_c_hi_r <= (PROD_W - BYTE_W)'(rec_r.fsm.qty_a) * (PROD_W - BYTE_W)'(beta_c_abs_r[BETA_W-1:BYTE_W]);
      end
      S_RND: begin
        rec_r.fsm.qty_b <= hedge_qty(prod_lo_r, prod_hi_r);
        rec_r.fsm.qty_c <= hedge_qty(prod_c_lo_r, prod_c_hi_r);
      end
      default: ;
    endcase
  end

  // Read data
  function automatic logic [31:0] format_word(pair_rec_t rec, pair_word_t word, logic pending,
                                              logic structural);
    logic [31:0] data;
    data = '0;
    case (word)
      PW_CTRL: begin
        data[CTRL_ENABLE]   = rec.leg.enable;
        data[CTRL_WEIGHTED] = rec.leg.weighted;
      end
      PW_LEGS: begin
        data[SLOT_W-1:0] = rec.leg.slot_a;
        data[LEGS_SLOT_B_LSB+:SLOT_W] = rec.leg.slot_b;
      end
      PW_BETA: data[BETA_W-1:0] = rec.est.beta;
      PW_K: data[K_W-1:0] = rec.est.k;
      PW_THETA: begin
        data[THETA_W-1:0] = rec.theta_in;
        data[THETA_OUT_LSB+:THETA_W] = rec.theta_out;
      end
      PW_SIZE: data[QTY_W-1:0] = rec.fsm.qty_a;
      PW_HEDGE_TOL: data[QTY_W-1:0] = rec.fsm.hedge_tol;
      PW_WARM: data[WARM_W-1:0] = rec.est.warm_len;
      PW_COOLDOWN: data[15:0] = rec.fsm.cooldown;
      PW_SEED_VAR: data[SEED_VAR_W-1:0] = rec.est.seed_var;
      PW_BUCKET: data = {rec.bkt.burst, rec.bkt.rate};
      PW_GEN: data[GEN_W-1:0] = rec.est.gen;
      PW_THETA2: data = {rec.cmp.theta_out2, rec.cmp.theta_in2};
      PW_QTY_B: begin
        data[QTY_W-1:0] = rec.fsm.qty_b;
        data[QTY_B_BETA_NEG] = rec.fsm.beta_neg;
      end
      PW_STATE: begin
        data[STATE_PENDING] = pending;
        data[STATE_STRUCT]  = structural;
      end
      PW_LEG_C: begin
        data[SLOT_W-1:0]   = rec.leg.slot_c;
        data[LEG_C_BASKET] = rec.leg.basket;
      end
      PW_BETA_C: data[BETA_W-1:0] = rec.est.beta_c;
      PW_QTY_C: begin
        data[QTY_W-1:0] = rec.fsm.qty_c;
        data[QTY_C_BETA_C_NEG] = rec.fsm.beta_c_neg;
      end
      default: data = '0;
    endcase
    return data;
  endfunction

  always_ff @(posedge i_clk) begin
    if (state_r == S_SHD) begin
      rdata_r <= format_word(req_active_r ? act_r : base, req_word_r, pend_r[T_LEG][req_pair_r],
                             struct_r[req_pair_r]);
    end
  end

  // Select, pending and structural vectors
  assign table_we = !init_done_r || (state_r == S_WR);

  always_ff @(posedge i_clk) begin
    foreach (sel_r[t]) begin
      if (!i_rst_n) begin
        sel_r[t]  <= '0;
        pend_r[t] <= '0;
      end else if (flip[t]) begin
        sel_r[t]  <= sel_r[t] ^ pend_r[t];
        pend_r[t] <= '0;
      end else if (init_done_r && state_r == S_WR) begin
        pend_r[t][req_pair_r] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_struct_clear) begin
      struct_r <= '0;
    end else if (init_done_r && state_r == S_WR) begin
      struct_r[req_pair_r] <= struct_new_r;
    end
  end

  // Stage tables
  always_comb begin
    foreach (sel_r[t]) begin
      table_waddr[t] = init_done_r ? {!sel_r[t][req_pair_r], req_pair_r} : walk_r;
    end
  end

  ut_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(leg_cfg_t))
  ) u_leg_ram (
      .i_clk  (i_clk),
      .i_wen  (table_we),
      .i_waddr(table_waddr[T_LEG]),
      .i_wdata(init_done_r ? rec_r.leg : '0),
      .i_ren  (i_leg_rd_en),
      .i_raddr({sel_r[T_LEG][i_leg_rd_pair], i_leg_rd_pair}),
      .o_rdata(o_leg_rd_data)
  );

  ut_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(est_cfg_t))
  ) u_est_ram (
      .i_clk  (i_clk),
      .i_wen  (table_we),
      .i_waddr(table_waddr[T_EST]),
      .i_wdata(init_done_r ? rec_r.est : '0),
      .i_ren  (i_est_rd_en),
      .i_raddr({sel_r[T_EST][i_est_rd_pair], i_est_rd_pair}),
      .o_rdata(o_est_rd_data)
  );

  ut_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(cmp_cfg_t))
  ) u_cmp_ram (
      .i_clk  (i_clk),
      .i_wen  (table_we),
      .i_waddr(table_waddr[T_CMP]),
      .i_wdata(init_done_r ? rec_r.cmp : '0),
      .i_ren  (i_cmp_rd_en),
      .i_raddr({sel_r[T_CMP][i_cmp_rd_pair], i_cmp_rd_pair}),
      .o_rdata(o_cmp_rd_data)
  );

  ut_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(fsm_cfg_t))
  ) u_fsm_ram (
      .i_clk  (i_clk),
      .i_wen  (table_we),
      .i_waddr(table_waddr[T_FSM]),
      .i_wdata(init_done_r ? rec_r.fsm : '0),
      .i_ren  (i_fsm_rd_en),
      .i_raddr({sel_r[T_FSM][i_fsm_rd_pair], i_fsm_rd_pair}),
      .o_rdata(o_fsm_rd_data)
  );

  ut_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(bucket_cfg_t))
  ) u_bkt_ram (
      .i_clk  (i_clk),
      .i_wen  (table_we),
      .i_waddr(table_waddr[T_BKT]),
      .i_wdata(init_done_r ? rec_r.bkt : '0),
      .i_ren  (i_bkt_rd_en),
      .i_raddr({sel_r[T_BKT][i_bkt_rd_pair], i_bkt_rd_pair}),
      .o_rdata(o_bkt_rd_data)
  );

  ut_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(REC_W)
  ) u_soft_ram (
      .i_clk  (i_clk),
      .i_en   (soft_en),
      .i_we   (soft_we),
      .i_addr (soft_addr),
      .i_wdata(soft_wdata),
      .o_rdata(soft_rdata)
  );

  assign o_struct = struct_r;
  assign o_sw_done = done_r;
  assign o_sw_rdata = rdata_r;
  assign o_init_done = init_done_r;

`ifndef SYNTHESIS
  // Software only touches the tables while every bank select agrees
  a_sel_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sw_valid |-> (sel_r[T_EST] == sel_r[T_LEG]) && (sel_r[T_CMP] == sel_r[T_LEG]) &&
                     (sel_r[T_FSM] == sel_r[T_LEG]) && (sel_r[T_BKT] == sel_r[T_LEG]));

  a_no_write_on_flip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == S_WR) |-> !(|flip));

  a_sw_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sw_valid |-> (state_r == S_IDLE) && init_done_r);

  // The basket bit is kept in three tables and must never differ among them
  a_basket_copies_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == S_WR) |-> (rec_r.est.basket == rec_r.leg.basket) && (rec_r.fsm.basket == rec_r.leg.basket));
`endif

endmodule

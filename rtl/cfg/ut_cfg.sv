// Configuration unit: the APB slave and its transfer sequencer. A transfer is
// captured in its setup phase, decoded in the next cycle and answered with a
// registered pready, so every transfer has at least one wait state. Plain
// registers sit in ut_cfg_regs and the commit in ut_cfg_commit, and table
// accesses hand off to the pair or limit submodule and wait for its done.
module ut_cfg
  import ut_pkg::*;
  import ut_reg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4
    input  logic              i_psel,
    input  logic              i_penable,
    input  logic              i_pwrite,
    input  logic [APB_AW-1:0] i_paddr,
    input  logic [APB_DW-1:0] i_pwdata,
    input  logic [       3:0] i_pstrb,
    // pprot carries no meaning for this slave
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [       2:0] i_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [APB_DW-1:0] o_prdata,
    output logic              o_pready,
    output logic              o_pslverr,

    input  logic i_init_done,
    output logic o_init_done,

    // Unbanked configuration
    output line_cfg_t        [ 1:0] o_line_cfg,
    output logic             [23:0] o_gap_window,
    output fsm_global_cfg_t         o_fsm_gcfg,
    output risk_global_cfg_t        o_risk_gcfg,

    // Commit token
    output logic   o_commit_req,
    output epoch_t o_commit_epoch,
    input  logic   i_commit_ack,

    // Table read ports and commit pulses
    input  logic                       i_leg_rd_en,
    input  pair_t                      i_leg_rd_pair,
    output leg_cfg_t                   o_leg_rd_data,
    input  logic                       i_leg_commit,
    input  logic                       i_est_rd_en,
    input  pair_t                      i_est_rd_pair,
    output est_cfg_t                   o_est_rd_data,
    input  logic                       i_est_commit,
    input  logic                       i_cmp_rd_en,
    input  pair_t                      i_cmp_rd_pair,
    output cmp_cfg_t                   o_cmp_rd_data,
    input  logic                       i_cmp_commit,
    input  logic                       i_fsm_rd_en,
    input  pair_t                      i_fsm_rd_pair,
    output fsm_cfg_t                   o_fsm_rd_data,
    input  logic                       i_fsm_commit,
    input  logic                       i_lim_rd_en,
    input  slot_t       [NUM_LEGS-1:0] i_lim_rd_slot,
    output inst_limit_t [NUM_LEGS-1:0] o_lim_rd_data,
    input  logic                       i_bkt_rd_en,
    input  pair_t                      i_bkt_rd_pair,
    output bucket_cfg_t                o_bkt_rd_data,
    input  logic                       i_lim_commit,
    input  logic                       i_risk_commit,

    // Instrument-table command
    output logic       o_lk_cmd_valid,
    output lk_cmd_t    o_lk_cmd,
    input  logic       i_lk_cmd_busy,
    input  logic       i_lk_cmd_done,
    input  lk_result_e i_lk_cmd_result,

    // Fan-out write
    output logic  o_fo_wr_valid,
    output slot_t o_fo_wr_slot,
    output lane_t o_fo_wr_lane,
    output pair_t o_fo_wr_pair,
    output logic  o_fo_wr_enable,
    input  logic  i_fo_wr_done,

    // Book read
    output logic       o_bk_rd_valid,
    output slot_t      o_bk_rd_slot,
    input  logic       i_bk_rd_done,
    input  book_view_t i_bk_rd_data,

    // Position read and reload
    output logic                  o_pos_rd_valid,
    output slot_t                 o_pos_rd_slot,
    input  logic                  i_pos_rd_done,
    input  pos_view_t             i_pos_rd_data,
    output logic                  o_pos_wr_valid,
    output slot_t                 o_pos_wr_slot,
    output pos_t                  o_pos_wr_data,
    input  logic                  i_pos_wr_done,
    input  logic      [POS_W-1:0] i_gross,

    // Drain
    output logic [NUM_PAIRS-1:0] o_drain_req,
    input  logic [NUM_PAIRS-1:0] i_drained,

    // Kill switch
    output logic o_kill_set,
    output logic o_kill_clr,
    input  logic i_kill,

    // Statistics and interrupts
    input  stat_vec_t       i_stat,
    input  logic            i_lost_valid,
    input  seq_t            i_lost_count,
    input  logic      [1:0] i_drop_valid,
    input  drop_e     [1:0] i_drop_reason,
    input  irq_vec_t        i_irq,
    output logic            o_irq,

    // Integrity monitor and decision log
    output mon_cfg_t                    o_mon_cfg,
    output logic                        o_mon_cause_clr,
    input  mon_cause_t                  i_mon_cause,
    input  logic       [      TS_W-1:0] i_mon_now,
    output log_cfg_t                    o_log_cfg,
    input  logic       [LOG_FILL_W-1:0] i_log_fill
);

  typedef enum logic [2:0] {
    A_IDLE,
    A_DECODE,
    A_STAT,
    A_PAIR,
    A_LIMIT,
    A_RESP
  } apb_state_e;

  typedef enum logic [3:0] {
    K_NONE,
    K_REG,
    K_CMD,
    K_COMMIT,
    K_RISK,
    K_COUNTER,
    K_PAIR,
    K_LIMIT,
    K_MON
  } kind_e;

  localparam int unsigned PAIR_WORD_LSB = $clog2(PAIR_STRIDE);
  localparam int unsigned BASKET_WORD_LSB = $clog2(BASKET_STRIDE);

  // APB request
  apb_state_e state_r;
  apb_state_e state_nxt;
  logic req_write_r;
  addr_t req_addr_r;
  logic [31:0] req_wdata_r;
  logic [3:0] req_strb_r;
  logic pready_r;
  logic pslverr_r;
  logic [31:0] prdata_r;
  logic pready_nxt;
  logic pslverr_nxt;
  logic [31:0] prdata_nxt;

  // Decode
  logic in_pair;
  logic in_basket;
  logic in_limit;
  logic in_stat;
  logic in_lost;
  logic in_drop;
  logic in_risk;
  logic in_line;
  logic in_drain;
  logic in_mon;
  logic upper_half;
  pair_t entry;
  pair_word_t entry_word;
  kind_e kind;
  logic read_only;
  logic bad_value;
  logic [31:0] reg_rdata;
  logic [63:0] mon_rdata;
  logic mon_read_low;
  logic mon_read_high;
  logic [CNT_IDX_W-1:0] cnt_index;
  logic cnt_hi;
  logic err;
  logic hold;
  logic busy_err;
  logic exec;
  logic wr_exec;

  // Strobes and the high-word holding register
  logic kill_set_r;
  logic kill_clr_r;
  logic stat_clear_r;
  logic [31:0] high_hold_r;

  // Commit
  logic commit_busy;
  logic commit_refused;
  epoch_t written_epoch;
  epoch_t epoch;
  logic commit_accept;
  logic commit_refuse;
  logic commit_done;
  logic flip_leg;
  logic flip_est;
  logic flip_cmp;
  logic flip_fsm;
  logic flip_lim;
  logic [NUM_PAIRS-1:0] struct_pend;
  logic [31:0] risk_rdata;

  // Commands
  logic [NUM_CMDS-1:0] cmd_busy_vec;
  logic cmd_busy;

  // Submodules
  logic pair_valid_r;
  logic struct_clear_r;
  logic pair_done;
  logic [31:0] pair_rdata;
  logic pair_init_done;
  logic limit_valid_r;
  logic limit_done;
  inst_limit_t limit_rdata;
  logic limit_init_done;
  logic [63:0] cnt_rdata;
  stat_vec_t stat_event;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  // Every region is aligned to its size, so its upper address bits name it
  assign in_pair = req_addr_r[19:15] == A_PAIR_SHADOW[19:15];
  assign in_basket = req_addr_r[19:13] == A_BASKET_SHADOW[19:13];
  assign in_limit = req_addr_r[19:13] == A_LIMIT_SHADOW[19:13];
  assign in_stat = req_addr_r[19:9] == A_STAT_BASE[19:9];
  assign in_lost = req_addr_r[19:3] == A_LOST[19:3];
  assign in_drop = req_addr_r[19:8] == A_DROP_BASE[19:8];
  assign in_risk = req_addr_r[19:5] == A_RISK_SHADOW[19:5];
  assign in_line = req_addr_r[19:7] == A_LINE_BASE[19:7];
  assign in_drain = req_addr_r[19:6] == A_DRAIN_REQ[19:6];
  assign in_mon = req_addr_r[19:8] == A_MON_BASE[19:8];

  // Active window, active risk copy or drained status
  always_comb begin
    if (in_pair) upper_half = req_addr_r[14];
    else if (in_basket || in_limit) upper_half = req_addr_r[12];
    else if (in_risk) upper_half = req_addr_r[4];
    else upper_half = req_addr_r[5];
  end

  // Entry and word of the pair and basket windows, which share the pair tables
  always_comb begin
    if (in_basket) begin
      entry = req_addr_r[BASKET_WORD_LSB+:PAIR_W];
      entry_word = PW_LEG_C + pair_word_t'(req_addr_r[3:2]);
    end else begin
      entry = req_addr_r[PAIR_WORD_LSB+:PAIR_W];
      entry_word = pair_word_t'(req_addr_r[5:2]);
    end
  end

  always_comb begin
    kind = K_NONE;
    read_only = 1'b0;
    cnt_index = '0;
    cnt_hi = req_addr_r[2];
    if (req_addr_r[1:0] == 2'b00) begin
      if (in_pair) begin
        if (req_addr_r[5:2] != 4'hF) kind = K_PAIR;
        read_only = upper_half || (entry_word >= PW_GEN);
      end else if (in_basket) begin
        if (req_addr_r[3:2] != 2'd3) kind = K_PAIR;
        read_only = upper_half || (entry_word == PW_QTY_C);
      end else if (in_limit) begin
        kind = K_LIMIT;
        read_only = upper_half;
      end else if (in_stat) begin
        if (req_addr_r[8:3] < 6'(ST_COUNT)) kind = K_COUNTER;
        read_only = 1'b1;
        cnt_index = CNT_IDX_W'(req_addr_r[8:3]);
      end else if (in_lost) begin
        kind = K_COUNTER;
        read_only = 1'b1;
        cnt_index = CNT_IDX_W'(CNT_LOST);
      end else if (in_drop) begin
        kind = K_COUNTER;
        read_only = 1'b1;
        cnt_index = CNT_IDX_W'(CNT_DROP) + CNT_IDX_W'(req_addr_r[7:3]);
      end else if (in_risk) begin
        kind = K_RISK;
        read_only = upper_half;
      end else if (in_line) begin
        if (req_addr_r[5:0] == 6'(LINE_CTRL) || req_addr_r[5:0] == 6'(LINE_UDP_PORT) ||
            req_addr_r[5:0] == 6'(LINE_GROUP_VALID) || req_addr_r[5]) begin
          kind = K_REG;
        end
      end else if (in_drain) begin
        kind = K_REG;
        read_only = upper_half;
      end else if (in_mon) begin
        // Control and cause words, map rows, windows, then the log's three words
        case (req_addr_r[7:6])
          2'd0: begin
            if (!req_addr_r[5]) kind = K_MON;
            read_only = req_addr_r[4:2] != 3'd0;
          end
          2'd1, 2'd2: if (32'(req_addr_r[5:2]) < NUM_STAGES) kind = K_MON;
          default: begin
            if (req_addr_r[5:2] <= 4'd2) kind = K_MON;
            read_only = req_addr_r[5:2] == 4'd2;
          end
        endcase
      end else begin
        case (req_addr_r)
          A_ID, A_STATUS, A_GROSS, A_COMMIT_STATUS, A_EPOCH, A_LK_STATUS, A_FO_STATUS,
          A_BK_STATUS, A_BK_INST_ID, A_BK_BID, A_BK_ASK, A_BK_BID_QTY, A_BK_ASK_QTY,
          A_BK_STATE, A_BK_SEQ_LO, A_BK_SEQ_HI, A_POS_STATUS, A_POS_POSITION,
          A_POS_OPEN_BUY, A_POS_OPEN_SELL: begin
            kind = K_REG;
            read_only = 1'b1;
          end
          A_GAP_WINDOW, A_PEND_TIMEOUT, A_FSM_CTRL, A_KILL, A_IRQ_STATUS, A_IRQ_ENABLE,
          A_STAT_CLEAR, A_LK_KEY, A_POS_WDATA:
          kind = K_REG;
          A_COMMIT: kind = K_COMMIT;
          A_LK_CMD, A_FO_CMD, A_BK_CMD, A_POS_CMD: kind = K_CMD;
          default: kind = K_NONE;
        endcase
      end
    end
  end

  // Field values that a write may not carry
  always_comb begin
    bad_value = 1'b0;
    if (kind == K_PAIR && entry_word == PW_K) begin
      bad_value = (req_wdata_r[K_W-1:0] < K_W'(K_MIN)) || (req_wdata_r[K_W-1:0] > K_W'(K_MAX));
    end else if (kind == K_REG && in_line && req_addr_r[5:0] == 6'(LINE_CTRL)) begin
      bad_value = req_wdata_r[LINE_VLAN_MODE_LSB+:2] == 2'd3;
    end else if (kind == K_CMD && req_addr_r == A_LK_CMD) begin
      bad_value = req_wdata_r[1:0] > 2'(LKC_DELETE);
    end
  end

  // Commands that are still running
  always_comb begin
    case (req_addr_r)
      A_LK_CMD:  cmd_busy = cmd_busy_vec[CMD_LOOKUP];
      A_FO_CMD:  cmd_busy = cmd_busy_vec[CMD_FANOUT];
      A_BK_CMD:  cmd_busy = cmd_busy_vec[CMD_BOOK];
      A_POS_CMD: cmd_busy = cmd_busy_vec[CMD_POSITION];
      default:   cmd_busy = 1'b0;
    endcase
  end

  assign err = (kind == K_NONE) || (req_write_r && (read_only || bad_value || req_strb_r != 4'hF));

  always_comb begin
    hold = 1'b0;
    case (kind)
      K_PAIR, K_LIMIT, K_RISK: hold = !i_init_done || commit_busy;
      K_COMMIT: hold = req_write_r && (!i_init_done || commit_busy);
      K_CMD: hold = req_write_r && !i_init_done;
      default: ;
    endcase
  end

  assign busy_err = (kind == K_CMD) && req_write_r && cmd_busy;
  assign exec = (state_r == A_DECODE) && !err && !hold && !busy_err;
  assign wr_exec = exec && req_write_r;

  // ---------------------------------------------------------------------------
  // Transfer sequencing
  // ---------------------------------------------------------------------------
  always_comb begin
    state_nxt   = state_r;
    pready_nxt  = 1'b0;
    pslverr_nxt = 1'b0;
    prdata_nxt  = '0;
    case (state_r)
      A_IDLE:  if (i_psel) state_nxt = A_DECODE;
      A_DECODE: begin
        if (err || (!hold && busy_err)) begin
          state_nxt   = A_RESP;
          pready_nxt  = 1'b1;
          pslverr_nxt = 1'b1;
        end else if (!hold) begin
          case (kind)
            K_COUNTER: state_nxt = A_STAT;
            K_PAIR: state_nxt = A_PAIR;
            K_LIMIT: state_nxt = A_LIMIT;
            default: begin
              state_nxt  = A_RESP;
              pready_nxt = 1'b1;
              if (req_write_r) prdata_nxt = '0;
              else if (kind == K_RISK) prdata_nxt = risk_rdata;
              else if (kind == K_MON) prdata_nxt = mon_read_high ? high_hold_r : mon_rdata[31:0];
              else prdata_nxt = reg_rdata;
            end
          endcase
        end
      end
      A_STAT: begin
        state_nxt  = A_RESP;
        pready_nxt = 1'b1;
        prdata_nxt = cnt_hi ? high_hold_r : cnt_rdata[31:0];
      end
      A_PAIR: begin
        if (pair_done) begin
          state_nxt  = A_RESP;
          pready_nxt = 1'b1;
          prdata_nxt = req_write_r ? '0 : pair_rdata;
        end
      end
      A_LIMIT: begin
        if (limit_done) begin
          state_nxt  = A_RESP;
          pready_nxt = 1'b1;
          prdata_nxt = req_write_r ? '0 : limit_rdata;
        end
      end
      A_RESP:  state_nxt = A_IDLE;
      default: state_nxt = A_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= A_IDLE;
      pready_r  <= 1'b0;
      pslverr_r <= 1'b0;
      prdata_r  <= '0;
    end else begin
      state_r   <= state_nxt;
      pready_r  <= pready_nxt;
      pslverr_r <= pslverr_nxt;
      prdata_r  <= prdata_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == A_IDLE && i_psel) begin
      req_write_r <= i_pwrite;
      req_addr_r  <= i_paddr;
      req_wdata_r <= i_pwdata;
      req_strb_r  <= i_pstrb;
    end
  end

  // Gate the response with the reset itself, because the response flops
  // clear only at the end of the first reset cycle
  assign o_pready  = pready_r && i_rst_n;
  assign o_pslverr = pslverr_r && i_rst_n;
  assign o_prdata  = prdata_r;

  // Kill strobes and counter clear act in the cycle that completes the write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kill_set_r   <= 1'b0;
      kill_clr_r   <= 1'b0;
      stat_clear_r <= 1'b0;
    end else begin
      kill_set_r <= wr_exec && req_addr_r == A_KILL && req_wdata_r[KILL_SET];
      kill_clr_r   <= wr_exec && req_addr_r == A_KILL && !req_wdata_r[KILL_SET] &&
                      req_wdata_r[KILL_CLR];
      stat_clear_r <= wr_exec && req_addr_r == A_STAT_CLEAR && req_wdata_r[0];
    end
  end

  // High-word holding register of the counters and the monitor's timestamps
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      high_hold_r <= '0;
    end else if (state_r == A_STAT && !cnt_hi) begin
      high_hold_r <= cnt_rdata[63:32];
    end else if (exec && !req_write_r && kind == K_MON && mon_read_low) begin
      high_hold_r <= mon_rdata[63:32];
    end
  end

  // ---------------------------------------------------------------------------
  // Plain registers, commands and interrupts
  // ---------------------------------------------------------------------------
  ut_cfg_regs u_regs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_write         (wr_exec && kind == K_REG),
      .i_addr          (req_addr_r),
      .i_wdata         (req_wdata_r),
      .o_rdata         (reg_rdata),
      .i_init_done     (i_init_done),
      .i_kill          (i_kill),
      .i_gross         (i_gross),
      .i_commit_busy   (commit_busy),
      .i_commit_refused(commit_refused),
      .i_commit_epoch  (written_epoch),
      .i_epoch         (epoch),
      .o_line_cfg      (o_line_cfg),
      .o_gap_window    (o_gap_window),
      .o_fsm_gcfg      (o_fsm_gcfg),
      .i_cmd_write     (wr_exec && kind == K_CMD),
      .o_cmd_busy      (cmd_busy_vec),
      .o_lk_cmd_valid  (o_lk_cmd_valid),
      .o_lk_cmd        (o_lk_cmd),
      .i_lk_cmd_busy   (i_lk_cmd_busy),
      .i_lk_cmd_done   (i_lk_cmd_done),
      .i_lk_cmd_result (i_lk_cmd_result),
      .o_fo_wr_valid   (o_fo_wr_valid),
      .o_fo_wr_slot    (o_fo_wr_slot),
      .o_fo_wr_lane    (o_fo_wr_lane),
      .o_fo_wr_pair    (o_fo_wr_pair),
      .o_fo_wr_enable  (o_fo_wr_enable),
      .i_fo_wr_done    (i_fo_wr_done),
      .o_bk_rd_valid   (o_bk_rd_valid),
      .o_bk_rd_slot    (o_bk_rd_slot),
      .i_bk_rd_done    (i_bk_rd_done),
      .i_bk_rd_data    (i_bk_rd_data),
      .o_pos_rd_valid  (o_pos_rd_valid),
      .o_pos_rd_slot   (o_pos_rd_slot),
      .i_pos_rd_done   (i_pos_rd_done),
      .i_pos_rd_data   (i_pos_rd_data),
      .o_pos_wr_valid  (o_pos_wr_valid),
      .o_pos_wr_slot   (o_pos_wr_slot),
      .o_pos_wr_data   (o_pos_wr_data),
      .i_pos_wr_done   (i_pos_wr_done),
      .o_drain_req     (o_drain_req),
      .i_drained       (i_drained),
      .i_irq           (i_irq),
      .i_commit_done   (commit_done),
      .i_commit_refuse (commit_refuse),
      .o_irq           (o_irq)
  );

  // ---------------------------------------------------------------------------
  // Integrity monitor and decision log registers
  // ---------------------------------------------------------------------------
  ut_cfg_mon u_mon_regs (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_write        (wr_exec && kind == K_MON),
      .i_addr         (req_addr_r),
      .i_wdata        (req_wdata_r),
      .o_rdata        (mon_rdata),
      .o_read_low     (mon_read_low),
      .o_read_high    (mon_read_high),
      .o_mon_cfg      (o_mon_cfg),
      .o_mon_cause_clr(o_mon_cause_clr),
      .i_mon_cause    (i_mon_cause),
      .i_mon_now      (i_mon_now),
      .o_log_cfg      (o_log_cfg),
      .i_log_fill     (i_log_fill)
  );

  // ---------------------------------------------------------------------------
  // Commit and global risk values
  // ---------------------------------------------------------------------------
  ut_cfg_commit u_commit (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_commit_write (wr_exec && kind == K_COMMIT),
      .i_risk_write   (wr_exec && kind == K_RISK),
      .i_risk_word    (req_addr_r[3:2]),
      .i_risk_active  (upper_half),
      .i_wdata        (req_wdata_r),
      .i_struct_pend  (struct_pend),
      .i_drained      (i_drained),
      .o_accept       (commit_accept),
      .o_refuse       (commit_refuse),
      .o_busy         (commit_busy),
      .o_done         (commit_done),
      .o_refused      (commit_refused),
      .o_written_epoch(written_epoch),
      .o_epoch        (epoch),
      .o_risk_rdata   (risk_rdata),
      .o_risk_gcfg    (o_risk_gcfg),
      .o_commit_req   (o_commit_req),
      .o_commit_epoch (o_commit_epoch),
      .i_commit_ack   (i_commit_ack),
      .i_leg_commit   (i_leg_commit),
      .i_est_commit   (i_est_commit),
      .i_cmp_commit   (i_cmp_commit),
      .i_fsm_commit   (i_fsm_commit),
      .i_lim_commit   (i_lim_commit),
      .i_risk_commit  (i_risk_commit),
      .o_flip_leg     (flip_leg),
      .o_flip_est     (flip_est),
      .o_flip_cmp     (flip_cmp),
      .o_flip_fsm     (flip_fsm),
      .o_flip_lim     (flip_lim)
  );

  // ---------------------------------------------------------------------------
  // Unbanked outputs
  // ---------------------------------------------------------------------------
  assign o_kill_set  = kill_set_r;
  assign o_kill_clr  = kill_clr_r;
  assign o_init_done = pair_init_done && limit_init_done;

  // ---------------------------------------------------------------------------
  // Tables and counters
  // ---------------------------------------------------------------------------
  // Table requests leave a cycle after the decode, which keeps the address
  // decode and its error checks off the RAM pins. The structural flags of an
  // accepted commit clear a cycle late for the same reason, which nothing
  // sees, because no table access can run until the commit has passed risk.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_valid_r   <= 1'b0;
      limit_valid_r  <= 1'b0;
      struct_clear_r <= 1'b0;
    end else begin
      pair_valid_r   <= exec && kind == K_PAIR;
      limit_valid_r  <= exec && kind == K_LIMIT;
      struct_clear_r <= commit_accept;
    end
  end

  ut_cfg_pair u_pair (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_leg_rd_en   (i_leg_rd_en),
      .i_leg_rd_pair (i_leg_rd_pair),
      .o_leg_rd_data (o_leg_rd_data),
      .i_est_rd_en   (i_est_rd_en),
      .i_est_rd_pair (i_est_rd_pair),
      .o_est_rd_data (o_est_rd_data),
      .i_cmp_rd_en   (i_cmp_rd_en),
      .i_cmp_rd_pair (i_cmp_rd_pair),
      .o_cmp_rd_data (o_cmp_rd_data),
      .i_fsm_rd_en   (i_fsm_rd_en),
      .i_fsm_rd_pair (i_fsm_rd_pair),
      .o_fsm_rd_data (o_fsm_rd_data),
      .i_bkt_rd_en   (i_bkt_rd_en),
      .i_bkt_rd_pair (i_bkt_rd_pair),
      .o_bkt_rd_data (o_bkt_rd_data),
      .i_flip_leg    (flip_leg),
      .i_flip_est    (flip_est),
      .i_flip_cmp    (flip_cmp),
      .i_flip_fsm    (flip_fsm),
      .i_flip_bkt    (flip_lim),
      .o_struct      (struct_pend),
      .i_struct_clear(struct_clear_r),
      .i_sw_valid    (pair_valid_r),
      .i_sw_write    (req_write_r),
      .i_sw_active   (upper_half),
      .i_sw_pair     (entry),
      .i_sw_word     (entry_word),
      .i_sw_wdata    (req_wdata_r),
      .o_sw_done     (pair_done),
      .o_sw_rdata    (pair_rdata),
      .o_init_done   (pair_init_done)
  );

  ut_cfg_limit u_limit (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rd_en    (i_lim_rd_en),
      .i_rd_slot  (i_lim_rd_slot),
      .o_rd_data  (o_lim_rd_data),
      .i_flip     (flip_lim),
      .i_sw_valid (limit_valid_r),
      .i_sw_write (req_write_r),
      .i_sw_active(upper_half),
      .i_sw_slot  (req_addr_r[2+:SLOT_W]),
      .i_sw_wdata (req_wdata_r),
      .o_sw_done  (limit_done),
      .o_sw_rdata (limit_rdata),
      .o_init_done(limit_init_done)
  );

  always_comb begin
    stat_event = i_stat;
    stat_event[ST_COMMITS] = i_stat[ST_COMMITS] || commit_done;
    stat_event[ST_COMMITS_REFUSED] = i_stat[ST_COMMITS_REFUSED] || commit_refuse;
  end

  ut_stats u_stats (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_stat       (stat_event),
      .i_lost_valid (i_lost_valid),
      .i_lost_count (i_lost_count),
      .i_drop_valid (i_drop_valid),
      .i_drop_reason(i_drop_reason),
      .i_clear      (stat_clear_r),
      .i_rd_index   (cnt_index),
      .o_rd_data    (cnt_rdata)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_pready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> i_psel && i_penable);

  a_no_response_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready && !o_pslverr);

  a_pslverr_with_pready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready);

  a_struct_clear_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) struct_clear_r |-> !pair_valid_r);

  a_no_shadow_write_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (pair_valid_r || limit_valid_r || (wr_exec && kind == K_RISK)) |-> !commit_busy);
`endif

endmodule

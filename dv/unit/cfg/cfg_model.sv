// Reference model of the configuration unit's registers and banked tables
package cfg_model_pkg;

  // Addresses
  localparam bit [19:0] R_ID = 'h000;
  localparam bit [19:0] R_STATUS = 'h004;
  localparam bit [19:0] R_GAP = 'h010;
  localparam bit [19:0] R_PEND = 'h014;
  localparam bit [19:0] R_FSM_CTRL = 'h018;
  localparam bit [19:0] R_KILL = 'h020;
  localparam bit [19:0] R_GROSS = 'h024;
  localparam bit [19:0] R_COMMIT = 'h030;
  localparam bit [19:0] R_COMMIT_STATUS = 'h034;
  localparam bit [19:0] R_EPOCH = 'h038;
  localparam bit [19:0] R_IRQ_STATUS = 'h040;
  localparam bit [19:0] R_IRQ_ENABLE = 'h044;
  localparam bit [19:0] R_STAT_CLEAR = 'h048;
  localparam bit [19:0] R_RISK_SHD = 'h060;
  localparam bit [19:0] R_RISK_ACT = 'h070;
  localparam bit [19:0] R_LK_KEY = 'h080;
  localparam bit [19:0] R_LK_CMD = 'h084;
  localparam bit [19:0] R_LK_STATUS = 'h088;
  localparam bit [19:0] R_FO_CMD = 'h090;
  localparam bit [19:0] R_FO_STATUS = 'h094;
  localparam bit [19:0] R_BK_CMD = 'h0A0;
  localparam bit [19:0] R_BK_STATUS = 'h0A4;
  localparam bit [19:0] R_BK_DATA = 'h0A8;
  localparam bit [19:0] R_POS_CMD = 'h0D0;
  localparam bit [19:0] R_POS_WDATA = 'h0D4;
  localparam bit [19:0] R_POS_STATUS = 'h0D8;
  localparam bit [19:0] R_POS_DATA = 'h0DC;
  localparam bit [19:0] R_LINE = 'h100;
  localparam bit [19:0] R_DRAIN_REQ = 'h200;
  localparam bit [19:0] R_DRAINED = 'h220;
  localparam bit [19:0] R_MON_CTRL = 'h300;
  localparam bit [19:0] R_MON_CAUSE = 'h304;
  localparam bit [19:0] R_MON_TS_PREV = 'h308;
  localparam bit [19:0] R_MON_TS_EVENT = 'h310;
  localparam bit [19:0] R_MON_NOW = 'h318;
  localparam bit [19:0] R_MON_MAP = 'h340;
  localparam bit [19:0] R_MON_WIN = 'h380;
  localparam bit [19:0] R_LOG_CTRL = 'h3C0;
  localparam bit [19:0] R_LOG_LEVEL = 'h3C4;
  localparam bit [19:0] R_LOG_FILL = 'h3C8;
  localparam bit [19:0] R_CNT = 'h1000;
  localparam bit [19:0] R_LOST = 'h1200;
  localparam bit [19:0] R_DROP = 'h1400;
  localparam bit [19:0] R_PAIR_SHD = 'h10000;
  localparam bit [19:0] R_PAIR_ACT = 'h14000;
  localparam bit [19:0] R_LIM_SHD = 'h18000;
  localparam bit [19:0] R_LIM_ACT = 'h19000;
  localparam bit [19:0] R_BASKET_SHD = 'h1A000;
  localparam bit [19:0] R_BASKET_ACT = 'h1B000;

  // Word numbers of the basket window, after the pair window's 16
  localparam int W_LEG_C = 16, W_BETA_C = 17, W_QTY_C = 18;

  localparam int NPAIR = 256;
  localparam int NSLOT = 1024;
  localparam int NSTAT = 44;
  localparam int NIRQ = 11;
  localparam int NSTAGE = 12;
  localparam int LOG_LEVEL_RESET = 128;
  localparam int M_IRQ_KILL = 0, M_IRQ_COMMIT_DONE = 4, M_IRQ_COMMIT_REFUSED = 5, M_IRQ_DRAINED = 6;
  localparam int M_ST_COMMITS = 36, M_ST_COMMITS_REFUSED = 37;

  // Transfer classes, for wait states and holds
  typedef enum {
    C_ERR,
    C_REG,
    C_CMD,
    C_COMMIT,
    C_RISK,
    C_CNT,
    C_PAIR_RD,
    C_PAIR_WR,
    C_LIM
  } cls_e;

  typedef struct {
    bit enable;
    bit weighted;
    bit [9:0] slot_a;
    bit [9:0] slot_b;
    bit [15:0] beta;
    bit [4:0] k;
    bit [7:0] th_in;
    bit [7:0] th_out;
    bit [23:0] size;
    bit [23:0] hedge;
    bit [15:0] warm;
    bit [15:0] cool;
    bit [31:0] seed;
    bit [15:0] rate;
    bit [15:0] burst;
    bit [7:0] gen;
    bit [15:0] th_in2;
    bit [15:0] th_out2;
    bit [23:0] qty_b;
    bit beta_neg;
    bit basket;
    bit [9:0] slot_c;
    bit [15:0] beta_c;
    bit [23:0] qty_c;
    bit beta_c_neg;
  } pair_m;

  class cfg_model;
    // Pair tables: software view and one active copy per reading stage
    pair_m act[NPAIR];
    pair_m shd[NPAIR];
    bit pend[NPAIR];
    bit strct[NPAIR];
    pair_m tbl[5][NPAIR];
    pair_m staged[NPAIR];
    bit staged_set[NPAIR];

    bit [31:0] lim_act[NSLOT];
    bit [31:0] lim_shd[NSLOT];
    bit lim_pend[NSLOT];
    bit [31:0] lim_staged[NSLOT];
    bit lim_staged_set[NSLOT];
    bit [31:0] lim_tbl[NSLOT];

    bit [31:0] risk_act[4];
    bit [31:0] risk_shd[4];
    bit risk_pend;
    bit [31:0] risk_staged[4];
    bit risk_staged_set;
    bit [31:0] risk_tbl[4];

    // Commit
    bit busy;
    bit req;
    bit [15:0] commit_epoch;
    bit [15:0] epoch;
    bit refused;
    bit [5:0] stage_done;

    // Unbanked registers
    bit [31:0] line_ctrl[2];
    bit [31:0] line_port[2];
    bit [31:0] line_gv[2];
    bit [31:0] line_group[2][8];
    bit [23:0] gap;
    bit [23:0] pend_to;
    bit kill_on_legged;
    bit [255:0] drain_req;
    bit [NIRQ-1:0] irq_status;
    bit [NIRQ-1:0] irq_enable;
    bit [31:0] cnt_hold;
    int kill_set_count;
    int kill_clr_count;
    bit stat_clear_now;
    bit [NIRQ-1:0] irq_clear_now;

    // Commands
    bit [31:0] lk_key;
    bit [31:0] lk_cmd;
    bit [2:0] lk_result;
    bit [31:0] lk_issued_key;
    bit [31:0] fo_cmd;
    bit [31:0] bk_cmd;
    bit [31:0] bk_data[8];
    bit [31:0] pos_cmd;
    bit [31:0] pos_wdata;
    bit [31:0] pos_issued_wdata;
    bit [31:0] pos_data[3];
    bit [3:0] cmd_busy;  // lookup, fan-out, book, position
    int cmd_starts[4];

    // Monitor and log registers, as register words
    bit mon_enable;
    bit [31:0] mon_map[NSTAGE];
    bit [31:0] mon_win[NSTAGE];
    bit log_enable;
    bit [8:0] log_level;
    int cause_clr_count;

    // Monitor and log inputs as they were in the transfer's first access cycle
    bit cause_valid;
    bit [2:0] cause_kind;
    bit [3:0] cause_stage;
    bit [6:0] cause_tag;
    bit [1:0] cause_lane;
    bit [63:0] cause_ts_prev;
    bit [63:0] cause_ts_event;
    bit [63:0] mon_now;
    bit [8:0] log_fill;

    // Counters
    longint unsigned cnt[NSTAT];
    longint unsigned lost;
    longint unsigned drop[2][16];

    // Counts as a read samples them, taken by the testbench in the setup cycle
    longint unsigned cnt_snap[NSTAT];
    longint unsigned lost_snap;
    longint unsigned drop_snap[2][16];

    // Inputs the testbench mirrors
    bit init_done;
    bit kill;
    bit [31:0] gross;
    bit [255:0] drained;

    function new();
      reset();
    endfunction

    function void reset();
      pair_m z;
      z = '{default: 0};
      foreach (act[p]) begin
        act[p] = z;
        shd[p] = z;
        pend[p] = 0;
        strct[p] = 0;
        staged_set[p] = 0;
        for (int t = 0; t < 5; t++) tbl[t][p] = z;
      end
      foreach (lim_act[s]) begin
        lim_act[s] = 0;
        lim_shd[s] = 0;
        lim_pend[s] = 0;
        lim_tbl[s] = 0;
        lim_staged_set[s] = 0;
      end
      risk_act = '{default: 0};
      risk_shd = '{default: 0};
      risk_tbl = '{default: 0};
      risk_pend = 0;
      risk_staged_set = 0;
      busy = 0;
      req = 0;
      commit_epoch = 0;
      epoch = 0;
      refused = 0;
      stage_done = 0;
      line_ctrl = '{default: 0};
      line_port = '{default: 0};
      line_gv = '{default: 0};
      foreach (line_group[l, g]) line_group[l][g] = 0;
      gap = 1024;
      pend_to = 24'hFFFFFF;
      kill_on_legged = 1;
      drain_req = 0;
      irq_status = 0;
      irq_enable = 0;
      cnt_hold = 0;
      stat_clear_now = 0;
      irq_clear_now = 0;
      lk_key = 0;
      lk_cmd = 0;
      lk_result = 0;
      fo_cmd = 0;
      bk_cmd = 0;
      bk_data = '{default: 0};
      pos_cmd = 0;
      pos_wdata = 0;
      pos_data = '{default: 0};
      cmd_busy = 0;
      mon_enable = 1;
      foreach (mon_map[st]) begin
        mon_map[st] = {
          15'b0,
          ut_mon_pkg::MON_CFG_RESET.map[st].end_ok,
          4'b0,
          ut_mon_pkg::MON_CFG_RESET.map[st].prev_ok
        };
        mon_win[st] = {
          ut_mon_pkg::MON_CFG_RESET.win[st][31:16], ut_mon_pkg::MON_CFG_RESET.win[st][15:0]
        };
      end
      log_enable = 1;
      log_level = 9'(LOG_LEVEL_RESET);
      cause_clr_count = 0;
      foreach (cnt[i]) cnt[i] = 0;
      lost = 0;
      foreach (drop[l, r]) drop[l][r] = 0;
      cnt_snap  = cnt;
      lost_snap = 0;
      drop_snap = drop;
    endfunction

    // Derived values from the register document
    function bit [23:0] hedge_qty(bit [23:0] size, bit [15:0] beta);
      longint unsigned prod;
      longint unsigned mag;
      mag  = beta[15] ? (65536 - longint'(beta)) : longint'(beta);
      prod = longint'(size) * mag;
      prod = (prod + 2048) >> 12;
      return (prod > 'hFFFFFF) ? 24'hFFFFFF : prod[23:0];
    endfunction

    function pair_m derive(pair_m r, pair_m a);
      r.qty_b = hedge_qty(r.size, r.beta);
      r.qty_c = hedge_qty(r.size, r.beta_c);
      r.th_in2 = 16'(r.th_in) * 16'(r.th_in);
      r.th_out2 = 16'(r.th_out) * 16'(r.th_out);
      r.beta_neg = r.beta[15];
      r.beta_c_neg = r.beta_c[15];
      if (r.enable != a.enable || structural(r, a)) r.gen = a.gen + 8'd1;
      else r.gen = a.gen;
      return r;
    endfunction

    function bit structural(pair_m r, pair_m a);
      return r.slot_a != a.slot_a || r.slot_b != a.slot_b || r.beta != a.beta ||
          r.basket != a.basket || r.slot_c != a.slot_c || r.beta_c != a.beta_c ||
          r.weighted != a.weighted;
    endfunction

    function bit [31:0] pair_word(pair_m r, int w, int p);
      case (w)
        0: return {30'b0, r.weighted, r.enable};
        1: return {6'b0, r.slot_b, 6'b0, r.slot_a};
        2: return {16'b0, r.beta};
        3: return {27'b0, r.k};
        4: return {16'b0, r.th_out, r.th_in};
        5: return {8'b0, r.size};
        6: return {8'b0, r.hedge};
        7: return {16'b0, r.warm};
        8: return {16'b0, r.cool};
        9: return r.seed;
        10: return {r.burst, r.rate};
        11: return {24'b0, r.gen};
        12: return {r.th_out2, r.th_in2};
        13: return {r.beta_neg, 7'b0, r.qty_b};
        14: return {30'b0, strct[p], pend[p]};
        W_LEG_C: return {15'b0, r.basket, 6'b0, r.slot_c};
        W_BETA_C: return {16'b0, r.beta_c};
        W_QTY_C: return {r.beta_c_neg, 7'b0, r.qty_c};
        default: return 0;
      endcase
    endfunction

    function pair_m pair_set(pair_m r, int w, bit [31:0] d);
      case (w)
        0: begin
          r.enable   = d[0];
          r.weighted = d[1];
        end
        1: begin
          r.slot_a = d[9:0];
          r.slot_b = d[25:16];
        end
        2: r.beta = d[15:0];
        3: r.k = d[4:0];
        4: begin
          r.th_in  = d[7:0];
          r.th_out = d[15:8];
        end
        5: r.size = d[23:0];
        6: r.hedge = d[23:0];
        7: r.warm = d[15:0];
        8: r.cool = d[15:0];
        9: r.seed = d;
        10: begin
          r.rate  = d[15:0];
          r.burst = d[31:16];
        end
        W_LEG_C: begin
          r.slot_c = d[9:0];
          r.basket = d[16];
        end
        W_BETA_C: r.beta_c = d[15:0];
        default: ;
      endcase
      return r;
    endfunction

    function pair_m pair_view(int p);
      return pend[p] ? shd[p] : act[p];
    endfunction

    function bit [31:0] risk_word(bit [31:0] v[4], int w);
      case (w)
        1: return {8'b0, v[1][23:0]};
        default: return v[w];
      endcase
    endfunction

    function bit [31:0] line_word(int l, int off);
      case (off)
        'h00: return line_ctrl[l];
        'h04: return line_port[l];
        'h08: return line_gv[l];
        default: return line_group[l][(off-'h20)/4];
      endcase
    endfunction

    // Class of an address; C_ERR when unmapped
    function cls_e classify(bit wr, bit [19:0] a, output bit ro);
      ro = 0;
      if (a[1:0] != 0) return C_ERR;
      if (a >= R_PAIR_SHD && a < R_LIM_SHD) begin
        if (a[5:2] == 15) return C_ERR;
        ro = (a >= R_PAIR_ACT) || (a[5:2] >= 11);
        return wr ? C_PAIR_WR : C_PAIR_RD;
      end
      if (a >= R_BASKET_SHD && a < R_BASKET_ACT + 'h10 * NPAIR) begin
        if (a[3:2] == 3) return C_ERR;
        ro = (a >= R_BASKET_ACT) || (a[3:2] == 2);
        return wr ? C_PAIR_WR : C_PAIR_RD;
      end
      if (a >= R_LIM_SHD && a < R_LIM_ACT + 4 * NSLOT) begin
        ro = a >= R_LIM_ACT;
        return C_LIM;
      end
      if ((a >= R_CNT && a < R_CNT + 8 * NSTAT) || (a >= R_LOST && a < R_LOST + 8) ||
          (a >= R_DROP && a < R_DROP + 'h100)) begin
        ro = 1;
        return C_CNT;
      end
      if (a >= R_RISK_SHD && a < R_RISK_ACT + 16) begin
        ro = a >= R_RISK_ACT;
        return C_RISK;
      end
      if (a >= R_LINE && a < R_LINE + 'h80) begin
        int off = a & 'h3F;
        if (off == 0 || off == 4 || off == 8 || off >= 'h20) return C_REG;
        return C_ERR;
      end
      if (a >= R_MON_CTRL && a < R_MON_CTRL + 'h100) begin
        if (a < R_MON_CTRL + 'h20) begin
          ro = a != R_MON_CTRL;
          return C_REG;
        end
        if (a >= R_MON_MAP && a < R_MON_MAP + 4 * NSTAGE) return C_REG;
        if (a >= R_MON_WIN && a < R_MON_WIN + 4 * NSTAGE) return C_REG;
        if (a == R_LOG_CTRL || a == R_LOG_LEVEL) return C_REG;
        if (a == R_LOG_FILL) begin
          ro = 1;
          return C_REG;
        end
        return C_ERR;
      end
      if (a >= R_DRAIN_REQ && a < R_DRAIN_REQ + 32) return C_REG;
      if (a >= R_DRAINED && a < R_DRAINED + 32) begin
        ro = 1;
        return C_REG;
      end
      case (a)
        R_ID, R_STATUS, R_GROSS, R_COMMIT_STATUS, R_EPOCH, R_LK_STATUS, R_FO_STATUS, R_BK_STATUS,
        R_POS_STATUS: begin
          ro = 1;
          return C_REG;
        end
        R_GAP, R_PEND, R_FSM_CTRL, R_KILL, R_IRQ_STATUS, R_IRQ_ENABLE, R_STAT_CLEAR, R_LK_KEY,
        R_POS_WDATA:
        return C_REG;
        R_COMMIT: return C_COMMIT;
        R_LK_CMD, R_FO_CMD, R_BK_CMD, R_POS_CMD: return C_CMD;
        default: ;
      endcase
      if (a >= R_BK_DATA && a < R_BK_DATA + 32) begin
        ro = 1;
        return C_REG;
      end
      if (a >= R_POS_DATA && a < R_POS_DATA + 12) begin
        ro = 1;
        return C_REG;
      end
      return C_ERR;
    endfunction

    function int cmd_index(bit [19:0] a);
      case (a)
        R_LK_CMD: return 0;
        R_FO_CMD: return 1;
        R_BK_CMD: return 2;
        default:  return 3;
      endcase
    endfunction

    // Wait states of an unheld transfer
    function int waits_of(cls_e c);
      case (c)
        C_CNT: return 2;
        C_PAIR_RD: return 5;
        C_PAIR_WR: return 8;
        C_LIM: return 3;
        default: return 1;
      endcase
    endfunction

    // Whether a transfer of this class waits for the walk or for a commit
    function bit waits_init(cls_e c, bit wr);
      return c inside {C_PAIR_RD, C_PAIR_WR, C_LIM, C_RISK} || (wr && c inside {C_COMMIT, C_CMD});
    endfunction

    function bit waits_commit(cls_e c, bit wr);
      return c inside {C_PAIR_RD, C_PAIR_WR, C_LIM, C_RISK} || (wr && c == C_COMMIT);
    endfunction

    function bit illegal_value(bit [19:0] a, bit [31:0] d);
      if (a >= R_PAIR_SHD && a < R_PAIR_ACT && a[5:2] == 3) return d[4:0] < 2 || d[4:0] > 16;
      if (a >= R_LINE && a < R_LINE + 'h80 && (a & 'h3F) == 0) return d[2:1] == 3;
      if (a == R_LK_CMD) return d[1:0] > 1;
      return 0;
    endfunction

    // Entry, word and window of a pair or basket window address
    function void entry_of(bit [19:0] a, output int p, output int w, output bit active);
      if (a >= R_BASKET_SHD) begin
        p = (a >> 4) & 255;
        w = W_LEG_C + a[3:2];
        active = a >= R_BASKET_ACT;
      end else begin
        p = (a >> 6) & 255;
        w = a[5:2];
        active = a >= R_PAIR_ACT;
      end
    endfunction

    // One completed transfer: returns the read data and pslverr expected
    function void access (bit wr, bit [19:0] a, bit [31:0] d, bit [3:0] strb, output bit [31:0] rd,
                          output bit err, output cls_e cls);
      bit ro;
      cls = classify(wr, a, ro);
      rd  = 0;
      err = (cls == C_ERR) || (wr && (ro || strb != 4'hF || illegal_value(a, d)));
      if (!err && wr && cls == C_CMD && cmd_busy[cmd_index(a)]) err = 1;
      if (err) begin
        cls = C_ERR;
        return;
      end
      case (cls)
        C_PAIR_RD: begin
          int p, w;
          bit active;
          entry_of(a, p, w, active);
          rd = pair_word(active ? act[p] : pair_view(p), w, p);
        end
        C_PAIR_WR: begin
          int p, w;
          bit active;
          pair_m r;
          entry_of(a, p, w, active);
          r = pair_set(pair_view(p), w, d);
          r = derive(r, act[p]);
          shd[p] = r;
          pend[p] = 1;
          strct[p] = structural(r, act[p]);
        end
        C_LIM: begin
          int s = (a >> 2) & 1023;
          if (wr) begin
            lim_shd[s]  = d;
            lim_pend[s] = 1;
          end else if (a >= R_LIM_ACT) rd = lim_act[s];
          else rd = lim_pend[s] ? lim_shd[s] : lim_act[s];
        end
        C_RISK: begin
          int w = a[3:2];
          if (wr) begin
            if (!risk_pend) risk_shd = risk_act;
            risk_shd[w] = (w == 1) ? {8'b0, d[23:0]} : d;
            risk_pend   = 1;
          end else if (a >= R_RISK_ACT) rd = risk_word(risk_act, w);
          else rd = risk_word(risk_pend ? risk_shd : risk_act, w);
        end
        C_CNT: begin
          longint unsigned v;
          if (a >= R_DROP) v = drop_snap[(a-R_DROP)>>7][((a-R_DROP)>>3)&15];
          else if (a >= R_LOST) v = lost_snap;
          else v = cnt_snap[(a-R_CNT)>>3];
          if (a[2]) rd = cnt_hold;
          else begin
            rd = v[31:0];
            cnt_hold = v[63:32];
          end
        end
        C_COMMIT: begin
          if (!wr) rd = {16'b0, commit_epoch};
          else begin
            bit refuse = 0;
            commit_epoch = d[15:0];
            for (int p = 0; p < NPAIR; p++) if (pend[p] && strct[p] && !drained[p]) refuse = 1;
            refused = refuse;
            if (refuse) begin
              irq_status[M_IRQ_COMMIT_REFUSED] = 1;
              cnt[M_ST_COMMITS_REFUSED]++;
            end else begin
              busy = 1;
              req = 1;
              stage_done = 0;
              for (int p = 0; p < NPAIR; p++) begin
                staged_set[p] = pend[p];
                staged[p] = shd[p];
                strct[p] = 0;
              end
              for (int s = 0; s < NSLOT; s++) begin
                lim_staged_set[s] = lim_pend[s];
                lim_staged[s] = lim_shd[s];
              end
              risk_staged_set = risk_pend;
              risk_staged = risk_shd;
            end
          end
        end
        C_CMD: begin
          int i = cmd_index(a);
          if (!wr) begin
            case (i)
              0: rd = lk_cmd;
              1: rd = fo_cmd;
              2: rd = {22'b0, bk_cmd[9:0]};
              default: rd = pos_cmd;
            endcase
          end else begin
            cmd_busy[i] = 1;
            cmd_starts[i]++;
            case (i)
              0: begin
                lk_cmd = d & 32'h03FF_0003;
                lk_issued_key = lk_key;
              end
              1: fo_cmd = d & 32'h80FF_33FF;
              2: bk_cmd = d;
              default: begin
                pos_cmd = d & 32'h8000_03FF;
                pos_issued_wdata = pos_wdata;
              end
            endcase
          end
        end
        default: rd = reg_access(wr, a, d);
      endcase
    endfunction

    // Monitor and log block; 64-bit values share the counters' holding word
    function bit [31:0] wide_read(bit [63:0] v, bit high);
      if (high) return cnt_hold;
      cnt_hold = v[63:32];
      return v[31:0];
    endfunction

    function bit [31:0] mon_access(bit wr, bit [19:0] a, bit [31:0] d);
      if (a >= R_MON_MAP && a < R_MON_MAP + 4 * NSTAGE) begin
        if (!wr) return mon_map[(a-R_MON_MAP)>>2];
        mon_map[(a-R_MON_MAP)>>2] = d & 32'h0001_0FFF;
        return 0;
      end
      if (a >= R_MON_WIN && a < R_MON_WIN + 4 * NSTAGE) begin
        if (!wr) return mon_win[(a-R_MON_WIN)>>2];
        mon_win[(a-R_MON_WIN)>>2] = d;
        return 0;
      end
      case (a)
        R_MON_CTRL:
        if (wr) begin
          mon_enable = d[0];
          if (d[1]) cause_clr_count++;
        end else return {31'b0, mon_enable};
        R_MON_CAUSE:
        return {14'b0, cause_lane, 1'b0, cause_tag, cause_stage, cause_kind, cause_valid};
        R_MON_TS_PREV, R_MON_TS_PREV + 4: return wide_read(cause_ts_prev, a[2]);
        R_MON_TS_EVENT, R_MON_TS_EVENT + 4: return wide_read(cause_ts_event, a[2]);
        R_MON_NOW, R_MON_NOW + 4: return wide_read(mon_now, a[2]);
        R_LOG_CTRL:
        if (wr) log_enable = d[0];
        else return {31'b0, log_enable};
        R_LOG_LEVEL:
        if (wr) log_level = d[8:0];
        else return {23'b0, log_level};
        R_LOG_FILL: return {23'b0, log_fill};
        default: ;
      endcase
      return 0;
    endfunction

    function bit [31:0] reg_access(bit wr, bit [19:0] a, bit [31:0] d);
      if (a >= R_MON_CTRL && a < R_MON_CTRL + 'h100) return mon_access(wr, a, d);
      if (a >= R_LINE && a < R_LINE + 'h80) begin
        int l = (a - R_LINE) >> 6;
        int off = a & 'h3F;
        if (!wr) return line_word(l, off);
        case (off)
          'h00: line_ctrl[l] = d & 32'h0FFF_0007;
          'h04: line_port[l] = d & 32'hFFFF;
          'h08: line_gv[l] = d & 32'hFF;
          default: line_group[l][(off-'h20)/4] = d;
        endcase
        return 0;
      end
      if (a >= R_DRAIN_REQ && a < R_DRAIN_REQ + 32) begin
        int w = (a - R_DRAIN_REQ) >> 2;
        if (!wr) return drain_req[32*w+:32];
        drain_req[32*w+:32] = d;
        return 0;
      end
      if (a >= R_DRAINED && a < R_DRAINED + 32) return drained[32*((a-R_DRAINED)>>2)+:32];
      if (a >= R_BK_DATA && a < R_BK_DATA + 32) return bk_data[(a-R_BK_DATA)>>2];
      if (a >= R_POS_DATA && a < R_POS_DATA + 12) return pos_data[(a-R_POS_DATA)>>2];
      case (a)
        R_ID: return 32'h5554_3254;
        R_STATUS: return {29'b0, kill, busy, init_done};
        R_GAP:
        if (wr) gap = d[23:0];
        else return {8'b0, gap};
        R_PEND:
        if (wr) pend_to = d[23:0];
        else return {8'b0, pend_to};
        R_FSM_CTRL:
        if (wr) kill_on_legged = d[0];
        else return {31'b0, kill_on_legged};
        R_KILL:
        if (wr) begin
          if (d[0]) kill_set_count++;
          else if (d[1]) kill_clr_count++;
        end else return {31'b0, kill};
        R_GROSS: return gross;
        R_COMMIT_STATUS: return {30'b0, refused, busy};
        R_EPOCH: return {16'b0, epoch};
        R_IRQ_STATUS:
        if (wr) irq_clear_now = d[NIRQ-1:0];
        else return 32'(irq_status);
        R_IRQ_ENABLE:
        if (wr) irq_enable = d[NIRQ-1:0];
        else return 32'(irq_enable);
        R_STAT_CLEAR: if (wr) stat_clear_now = d[0];
        R_LK_KEY:
        if (wr) lk_key = d;
        else return lk_key;
        R_LK_STATUS: return {25'b0, lk_result, 3'b0, cmd_busy[0]};
        R_FO_STATUS: return {31'b0, cmd_busy[1]};
        R_BK_STATUS: return {31'b0, cmd_busy[2]};
        R_POS_WDATA:
        if (wr) pos_wdata = d;
        else return pos_wdata;
        R_POS_STATUS: return {31'b0, cmd_busy[3]};
        default: ;
      endcase
      return 0;
    endfunction

    // A stage pulse: t is 0 leg, 1 est, 2 cmp, 3 fsm, 4 limits, buckets and
    // global risk values, 5 risk. Each flips its own tables, risk's puts the
    // epoch in force, and the commit ends with the last of the six, in any
    // order.
    function void stage_pulse(int t);
      if (!busy || stage_done[t]) return;
      stage_done[t] = 1;
      if (t < 5) begin
        for (int p = 0; p < NPAIR; p++) if (staged_set[p]) tbl[t][p] = staged[p];
      end
      if (t == 4) begin
        for (int s = 0; s < NSLOT; s++) if (lim_staged_set[s]) lim_tbl[s] = lim_staged[s];
        if (risk_staged_set) risk_tbl = risk_staged;
      end
      if (t == 5) epoch = commit_epoch;
      if (stage_done == '1) begin
        for (int p = 0; p < NPAIR; p++)
        if (staged_set[p]) begin
          act[p]  = staged[p];
          pend[p] = 0;
        end
        for (int s = 0; s < NSLOT; s++)
        if (lim_staged_set[s]) begin
          lim_act[s]  = lim_staged[s];
          lim_pend[s] = 0;
        end
        if (risk_staged_set) begin
          risk_act  = risk_staged;
          risk_pend = 0;
        end
        busy = 0;
        irq_status[M_IRQ_COMMIT_DONE] = 1;
        cnt[M_ST_COMMITS]++;
      end
    endfunction

  endclass

endpackage

// Unbanked register file: the global and line registers, the table commands,
// the drain requests, the interrupt status and the read multiplexer of every
// plain register. The transfer sequencer in ut_cfg has already decoded the
// access and checked its errors, so a write here always lands.
module ut_cfg_regs
  import ut_pkg::*;
  import ut_reg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Decoded access
    input  logic         i_write,
    input  addr_t        i_addr,
    input  logic  [31:0] i_wdata,
    output logic  [31:0] o_rdata,

    // State read through this file
    input logic               i_init_done,
    input logic               i_kill,
    input logic   [POS_W-1:0] i_gross,
    input logic               i_commit_busy,
    input logic               i_commit_refused,
    input epoch_t             i_commit_epoch,
    input epoch_t             i_epoch,

    // Register values
    output line_cfg_t       [          1:0] o_line_cfg,
    output logic            [         23:0] o_gap_window,
    output fsm_global_cfg_t                 o_fsm_gcfg,
    output logic            [NUM_PAIRS-1:0] o_drain_req,
    input  logic            [NUM_PAIRS-1:0] i_drained,

    // Commands
    input  logic                      i_cmd_write,
    output logic       [NUM_CMDS-1:0] o_cmd_busy,
    output logic                      o_lk_cmd_valid,
    output lk_cmd_t                   o_lk_cmd,
    input  logic                      i_lk_cmd_busy,
    input  logic                      i_lk_cmd_done,
    input  lk_result_e                i_lk_cmd_result,
    output logic                      o_fo_wr_valid,
    output slot_t                     o_fo_wr_slot,
    output lane_t                     o_fo_wr_lane,
    output pair_t                     o_fo_wr_pair,
    output logic                      o_fo_wr_enable,
    input  logic                      i_fo_wr_done,
    output logic                      o_bk_rd_valid,
    output slot_t                     o_bk_rd_slot,
    input  logic                      i_bk_rd_done,
    input  book_view_t                i_bk_rd_data,
    output logic                      o_pos_rd_valid,
    output slot_t                     o_pos_rd_slot,
    input  logic                      i_pos_rd_done,
    input  pos_view_t                 i_pos_rd_data,
    output logic                      o_pos_wr_valid,
    output slot_t                     o_pos_wr_slot,
    output pos_t                      o_pos_wr_data,
    input  logic                      i_pos_wr_done,

    // Interrupts
    input  irq_vec_t i_irq,
    input  logic     i_commit_done,
    input  logic     i_commit_refuse,
    output logic     o_irq
);

  localparam int unsigned NUM_LINES = 2;

  logic in_line;
  logic in_drain;
  logic drained_half;
  logic line;

  line_cfg_t [NUM_LINES-1:0] line_cfg_r;
  logic [23:0] gap_window_r;
  logic [23:0] pend_timeout_r;
  logic kill_on_legged_r;
  logic [INST_ID_W-1:0] lk_key_r;
  logic [31:0] pos_wdata_r;
  logic [NUM_PAIRS-1:0] drain_req_r;
  logic [NUM_PAIRS-1:0] drain_seen_r;
  logic [NUM_PAIRS-1:0] drain_both;
  logic kill_prev_r;
  irq_vec_t irq_status_r;
  irq_vec_t irq_clear_r;
  irq_vec_t irq_enable_r;
  irq_vec_t irq_event;
  logic [NUM_CMDS-1:0] cmd_busy;
  logic [31:0] lk_word;
  lk_result_e lk_result;
  logic [31:0] fo_word;
  logic [31:0] bk_word;
  book_view_t bk_data;
  logic [31:0] pos_word;
  pos_view_t pos_data;

  assign in_line = i_addr[19:7] == A_LINE_BASE[19:7];
  assign in_drain = i_addr[19:6] == A_DRAIN_REQ[19:6];
  assign drained_half = i_addr[5];
  assign line = i_addr[6];

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------
  always_comb begin
    o_rdata = '0;
    if (in_line) begin
      case (i_addr[5:0])
        6'(LINE_CTRL): begin
          o_rdata[0] = line_cfg_r[line].enable;
          o_rdata[LINE_VLAN_MODE_LSB+:2] = line_cfg_r[line].vlan_mode;
          o_rdata[LINE_VLAN_ID_LSB+:12] = line_cfg_r[line].vlan_id;
        end
        6'(LINE_UDP_PORT): o_rdata[15:0] = line_cfg_r[line].udp_port;
        6'(LINE_GROUP_VALID): o_rdata[NUM_GROUPS-1:0] = line_cfg_r[line].group_valid;
        default: o_rdata = line_cfg_r[line].group_addr[i_addr[4:2]];
      endcase
    end else if (in_drain) begin
      o_rdata = drained_half ? i_drained[32*i_addr[4:2]+:32] : drain_req_r[32*i_addr[4:2]+:32];
    end else begin
      case (i_addr)
        A_ID: o_rdata = ID_VALUE;
        A_STATUS: begin
          o_rdata[STATUS_INIT_DONE] = i_init_done;
          o_rdata[STATUS_COMMIT_BUSY] = i_commit_busy;
          o_rdata[STATUS_KILL] = i_kill;
        end
        A_GAP_WINDOW: o_rdata[23:0] = gap_window_r;
        A_PEND_TIMEOUT: o_rdata[23:0] = pend_timeout_r;
        A_FSM_CTRL: o_rdata[0] = kill_on_legged_r;
        A_KILL: o_rdata[0] = i_kill;
        A_GROSS: o_rdata = i_gross;
        A_COMMIT: o_rdata[EPOCH_W-1:0] = i_commit_epoch;
        A_COMMIT_STATUS: begin
          o_rdata[COMMIT_ST_BUSY] = i_commit_busy;
          o_rdata[COMMIT_ST_REFUSED] = i_commit_refused;
        end
        A_EPOCH: o_rdata[EPOCH_W-1:0] = i_epoch;
        A_IRQ_STATUS: o_rdata[IRQ_COUNT-1:0] = irq_status_r;
        A_IRQ_ENABLE: o_rdata[IRQ_COUNT-1:0] = irq_enable_r;
        A_LK_KEY: o_rdata = lk_key_r;
        A_LK_CMD: o_rdata = lk_word;
        A_LK_STATUS: begin
          o_rdata[0] = cmd_busy[CMD_LOOKUP];
          o_rdata[LK_RESULT_LSB+:3] = lk_result;
        end
        A_FO_CMD: o_rdata = fo_word;
        A_FO_STATUS: o_rdata[0] = cmd_busy[CMD_FANOUT];
        A_BK_CMD: o_rdata = bk_word;
        A_BK_STATUS: o_rdata[0] = cmd_busy[CMD_BOOK];
        A_BK_INST_ID: o_rdata = bk_data.inst_id;
        A_BK_BID: o_rdata = bk_data.bid;
        A_BK_ASK: o_rdata = bk_data.ask;
        A_BK_BID_QTY: o_rdata = bk_data.bid_qty;
        A_BK_ASK_QTY: o_rdata = bk_data.ask_qty;
        A_BK_STATE: begin
          o_rdata[1:0] = bk_data.state;
          o_rdata[BK_STALE] = bk_data.stale;
        end
        A_BK_SEQ_LO: o_rdata = bk_data.seq[31:0];
        A_BK_SEQ_HI: o_rdata = bk_data.seq[63:32];
        A_POS_CMD: o_rdata = pos_word;
        A_POS_WDATA: o_rdata = pos_wdata_r;
        A_POS_STATUS: o_rdata[0] = cmd_busy[CMD_POSITION];
        A_POS_POSITION: o_rdata = pos_data.position;
        A_POS_OPEN_BUY: o_rdata[QTY_W-1:0] = pos_data.open_buy;
        A_POS_OPEN_SELL: o_rdata[QTY_W-1:0] = pos_data.open_sell;
        default: o_rdata = '0;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_cfg_r <= '0;
      gap_window_r <= GAP_WINDOW_RESET;
      pend_timeout_r <= PEND_TIMEOUT_RESET;
      kill_on_legged_r <= 1'b1;
      irq_enable_r <= '0;
      lk_key_r <= '0;
      pos_wdata_r <= '0;
      drain_req_r <= '0;
    end else if (i_write) begin
      if (in_line) begin
        case (i_addr[5:0])
          6'(LINE_CTRL): begin
            line_cfg_r[line].enable <= i_wdata[0];
            line_cfg_r[line].vlan_mode <= vlan_mode_e'(i_wdata[LINE_VLAN_MODE_LSB+:2]);
            line_cfg_r[line].vlan_id <= i_wdata[LINE_VLAN_ID_LSB+:12];
          end
          6'(LINE_UDP_PORT): line_cfg_r[line].udp_port <= i_wdata[15:0];
          6'(LINE_GROUP_VALID): line_cfg_r[line].group_valid <= i_wdata[NUM_GROUPS-1:0];
          default: line_cfg_r[line].group_addr[i_addr[4:2]] <= i_wdata;
        endcase
      end else if (in_drain) begin
        drain_req_r[32*i_addr[4:2]+:32] <= i_wdata;
      end else begin
        case (i_addr)
          A_GAP_WINDOW: gap_window_r <= i_wdata[23:0];
          A_PEND_TIMEOUT: pend_timeout_r <= i_wdata[23:0];
          A_FSM_CTRL: kill_on_legged_r <= i_wdata[0];
          A_IRQ_ENABLE: irq_enable_r <= i_wdata[IRQ_COUNT-1:0];
          A_LK_KEY: lk_key_r <= i_wdata;
          A_POS_WDATA: pos_wdata_r <= i_wdata;
          default: ;
        endcase
      end
    end
  end

  assign o_line_cfg = line_cfg_r;
  assign o_gap_window = gap_window_r;
  assign o_fsm_gcfg.pend_timeout = pend_timeout_r;
  assign o_fsm_gcfg.kill_on_legged = kill_on_legged_r;
  assign o_drain_req = drain_req_r;

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  ut_cfg_cmd u_cmd (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_lk_start     (i_cmd_write && i_addr == A_LK_CMD),
      .i_fo_start     (i_cmd_write && i_addr == A_FO_CMD),
      .i_bk_start     (i_cmd_write && i_addr == A_BK_CMD),
      .i_pos_start    (i_cmd_write && i_addr == A_POS_CMD),
      .i_wdata        (i_wdata),
      .i_lk_key       (lk_key_r),
      .i_pos_wdata    (pos_wdata_r),
      .o_busy         (cmd_busy),
      .o_lk_word      (lk_word),
      .o_lk_result    (lk_result),
      .o_fo_word      (fo_word),
      .o_bk_word      (bk_word),
      .o_bk_data      (bk_data),
      .o_pos_word     (pos_word),
      .o_pos_data     (pos_data),
      .o_lk_cmd_valid (o_lk_cmd_valid),
      .o_lk_cmd       (o_lk_cmd),
      .i_lk_cmd_busy  (i_lk_cmd_busy),
      .i_lk_cmd_done  (i_lk_cmd_done),
      .i_lk_cmd_result(i_lk_cmd_result),
      .o_fo_wr_valid  (o_fo_wr_valid),
      .o_fo_wr_slot   (o_fo_wr_slot),
      .o_fo_wr_lane   (o_fo_wr_lane),
      .o_fo_wr_pair   (o_fo_wr_pair),
      .o_fo_wr_enable (o_fo_wr_enable),
      .i_fo_wr_done   (i_fo_wr_done),
      .o_bk_rd_valid  (o_bk_rd_valid),
      .o_bk_rd_slot   (o_bk_rd_slot),
      .i_bk_rd_done   (i_bk_rd_done),
      .i_bk_rd_data   (i_bk_rd_data),
      .o_pos_rd_valid (o_pos_rd_valid),
      .o_pos_rd_slot  (o_pos_rd_slot),
      .i_pos_rd_done  (i_pos_rd_done),
      .i_pos_rd_data  (i_pos_rd_data),
      .o_pos_wr_valid (o_pos_wr_valid),
      .o_pos_wr_slot  (o_pos_wr_slot),
      .o_pos_wr_data  (o_pos_wr_data),
      .i_pos_wr_done  (i_pos_wr_done)
  );

  assign o_cmd_busy = cmd_busy;

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  assign drain_both = drain_req_r & i_drained;

  always_comb begin
    irq_event = i_irq;
    irq_event[IRQ_KILL] = i_irq[IRQ_KILL] || (i_kill && !kill_prev_r);
    irq_event[IRQ_COMMIT_DONE] = i_irq[IRQ_COMMIT_DONE] || i_commit_done;
    irq_event[IRQ_COMMIT_REFUSED] = i_irq[IRQ_COMMIT_REFUSED] || i_commit_refuse;
    irq_event[IRQ_DRAINED] = i_irq[IRQ_DRAINED] || |(drain_both & ~drain_seen_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_clear_r  <= '0;
      kill_prev_r  <= 1'b1;
      drain_seen_r <= '0;
    end else begin
      kill_prev_r  <= i_kill;
      drain_seen_r <= drain_both;
      irq_clear_r  <= (i_write && i_addr == A_IRQ_STATUS) ? i_wdata[IRQ_COUNT-1:0] : '0;
      irq_status_r <= (irq_status_r & ~irq_clear_r) | irq_event;
    end
  end

  assign o_irq = |(irq_status_r & irq_enable_r);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_write_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> !$isunknown(
      {i_addr, i_wdata}
  ));
`endif

endmodule

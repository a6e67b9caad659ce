// Integrity monitor and decision log registers
module ut_cfg_mon
  import ut_pkg::*;
  import ut_reg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Decoded access; the upper read half is the high word of a timestamp
    // addressed by its low word
    input  logic         i_write,
    input  addr_t        i_addr,
    input  logic  [31:0] i_wdata,
    output logic  [63:0] o_rdata,
    output logic         o_read_low,
    output logic         o_read_high,

    // Monitor
    output mon_cfg_t              o_mon_cfg,
    output logic                  o_mon_cause_clr,
    input  mon_cause_t            i_mon_cause,
    input  logic       [TS_W-1:0] i_mon_now,

    // Decision log
    output log_cfg_t                  o_log_cfg,
    input  logic     [LOG_FILL_W-1:0] i_log_fill
);

  localparam int unsigned STAGE_W = $clog2(NUM_STAGES);

  typedef enum logic [1:0] {
    R_CTRL_CAUSE,
    R_MAP,
    R_WIN,
    R_LOG
  } region_e;

  region_e region;
  logic [STAGE_W-1:0] stage;
  logic stage_ok;
  mon_map_t [2**STAGE_W-1:0] map_view;
  mon_win_t [2**STAGE_W-1:0] win_view;
  mon_cfg_t mon_cfg_r;
  log_cfg_t log_cfg_r;
  logic cause_clr_r;

  assign region = region_e'(i_addr[7:6]);
  assign stage = i_addr[2+:STAGE_W];

  // The decoder refuses rows 12 to 15. Reads go through views padded to 16
  // rows so that no index can pass the end of the arrays.
  assign stage_ok = 32'(stage) < NUM_STAGES;

  always_comb begin
    map_view = '0;
    win_view = '0;
    map_view[NUM_STAGES-1:0] = mon_cfg_r.map;
    win_view[NUM_STAGES-1:0] = mon_cfg_r.win;
  end

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------
  always_comb begin
    o_rdata = '0;
    case (region)
      R_CTRL_CAUSE: begin
        case (i_addr)
          A_MON_CTRL: o_rdata[MON_CTRL_ENABLE] = mon_cfg_r.enable;
          A_MON_CAUSE: begin
            o_rdata[0] = i_mon_cause.valid;
            o_rdata[MON_CAUSE_KIND_LSB+:3] = i_mon_cause.kind;
            o_rdata[MON_CAUSE_STAGE_LSB+:4] = i_mon_cause.stage;
            o_rdata[MON_CAUSE_TAG_LSB+:MSG_TAG_W] = i_mon_cause.tag;
            o_rdata[MON_CAUSE_LANE_LSB+:LANE_W] = i_mon_cause.lane;
          end
          A_MON_TS_PREV_LO: o_rdata = i_mon_cause.ts_prev;
          A_MON_TS_EVENT_LO: o_rdata = i_mon_cause.ts_event;
          A_MON_NOW_LO: o_rdata = i_mon_now;
          default: o_rdata = '0;
        endcase
      end
      R_MAP: begin
        o_rdata[NUM_STAGES-1:0] = map_view[stage].prev_ok;
        o_rdata[MON_MAP_END_OK] = map_view[stage].end_ok;
      end
      // The window record is packed as the register, maximum over minimum
      R_WIN: o_rdata[$bits(mon_win_t)-1:0] = win_view[stage];
      default: begin
        case (i_addr)
          A_LOG_CTRL: o_rdata[LOG_CTRL_ENABLE] = log_cfg_r.enable;
          A_LOG_LEVEL: o_rdata[LOG_FILL_W-1:0] = log_cfg_r.irq_level;
          A_LOG_FILL: o_rdata[LOG_FILL_W-1:0] = i_log_fill;
          default: o_rdata = '0;
        endcase
      end
    endcase
  end

  assign o_read_low = (i_addr == A_MON_TS_PREV_LO) || (i_addr == A_MON_TS_EVENT_LO) ||
      (i_addr == A_MON_NOW_LO);
  assign o_read_high = (i_addr == A_MON_TS_PREV_HI) || (i_addr == A_MON_TS_EVENT_HI) ||
      (i_addr == A_MON_NOW_HI);

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mon_cfg_r <= ut_mon_pkg::MON_CFG_RESET;
      log_cfg_r.enable <= 1'b1;
      log_cfg_r.irq_level <= LOG_LEVEL_RESET;
    end else if (i_write) begin
      case (region)
        R_CTRL_CAUSE: begin
          if (i_addr == A_MON_CTRL) mon_cfg_r.enable <= i_wdata[MON_CTRL_ENABLE];
        end
        R_MAP: begin
          if (stage_ok) begin
            mon_cfg_r.map[stage].prev_ok <= i_wdata[NUM_STAGES-1:0];
            mon_cfg_r.map[stage].end_ok  <= i_wdata[MON_MAP_END_OK];
          end
        end
        R_WIN: if (stage_ok) mon_cfg_r.win[stage] <= i_wdata[$bits(mon_win_t)-1:0];
        default: begin
          if (i_addr == A_LOG_CTRL) log_cfg_r.enable <= i_wdata[LOG_CTRL_ENABLE];
          if (i_addr == A_LOG_LEVEL) log_cfg_r.irq_level <= i_wdata[LOG_FILL_W-1:0];
        end
      endcase
    end
  end

  // The clear leaves in the cycle that completes the write, as the kill
  // strobes do
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cause_clr_r <= 1'b0;
    end else begin
      cause_clr_r <= i_write && i_addr == A_MON_CTRL && i_wdata[MON_CTRL_CAUSE_CLR];
    end
  end

  assign o_mon_cfg = mon_cfg_r;
  assign o_mon_cause_clr = cause_clr_r;
  assign o_log_cfg = log_cfg_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_stage_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write && (region == R_MAP || region == R_WIN) |-> stage_ok);

  if (MON_WIN_MAX_LSB != MON_WIN_W || $bits(mon_win_t) != 32) begin : g_window_layout
    $error("MON_WIN layout no longer matches mon_win_t");
  end

  a_clear_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mon_cause_clr |=> !o_mon_cause_clr);
`endif

endmodule

// Stage timestamp history of the decision log. Every checked event writes
// its timestamp into its stage's table, by tag for the message stages and by
// tag and lane for the lane stages, and the build pipeline reads all tables
// of one trigger at once. A walk fills every entry with all ones after reset.
module ut_audit_history
  import ut_pkg::*;
  import ut_audit_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Only timestamps are kept, so last flags and verdict events go unread
    /* verilator lint_off UNUSEDSIGNAL */
    input stage_chk_t [NUM_STAGES-1:0] i_chk,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic                           i_rd_valid,
    input  msg_tag_t                       i_rd_tag,
    input  lane_t                          i_rd_lane,
    output ts_t      [AUD_HIST_STAGES-1:0] o_ts
);

  localparam int unsigned MSG_AW = $clog2(AUD_MSG_DEPTH);
  localparam int unsigned LANE_AW = $clog2(AUD_LANE_DEPTH);
  localparam int unsigned WALK_W = $clog2(AUD_WALK_CYCLES + 1);

  logic [AUD_HIST_STAGES-1:0] chk_valid_r;
  msg_tag_t [AUD_HIST_STAGES-1:0] chk_tag_r;
  lane_t [AUD_HIST_STAGES-1:NUM_MSG_STAGES] chk_lane_r;
  ts_t [AUD_HIST_STAGES-1:0] chk_ts_r;
  logic [WALK_W-1:0] walk_r;
  logic walking;

  // Events, registered once
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_valid_r <= '0;
    end else begin
      for (int s = 0; s < AUD_HIST_STAGES; s++) begin
        chk_valid_r[s] <= i_chk[s].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < AUD_HIST_STAGES; s++) begin
      chk_tag_r[s] <= i_chk[s].tag;
      chk_ts_r[s]  <= i_chk[s].ts;
    end
    for (int s = NUM_MSG_STAGES; s < AUD_HIST_STAGES; s++) begin
      chk_lane_r[s] <= i_chk[s].lane;
    end
  end

  // Walk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_r <= '0;
    end else if (walking) begin
      walk_r <= walk_r + 1'b1;
    end
  end

  assign walking = (32'(walk_r) < AUD_WALK_CYCLES);

  // Message stages, by tag
  for (genvar s = 0; s < NUM_MSG_STAGES; s++) begin : g_msg
    logic wen;
    logic [MSG_AW-1:0] waddr;
    ts_t wdata;

    always_comb begin
      if (walking) begin
        wen   = (32'(walk_r) < AUD_MSG_DEPTH);
        waddr = MSG_AW'(walk_r);
        wdata = '1;
      end else begin
        wen   = chk_valid_r[s];
        waddr = chk_tag_r[s];
        wdata = chk_ts_r[s];
      end
    end

    ut_ram_1r1w #(
        .DEPTH(AUD_MSG_DEPTH),
        .WIDTH(TS_W)
    ) u_table (
        .i_clk  (i_clk),
        .i_wen  (wen),
        .i_waddr(waddr),
        .i_wdata(wdata),
        .i_ren  (i_rd_valid),
        .i_raddr(i_rd_tag),
        .o_rdata(o_ts[s])
    );
  end

  // Lane stages, by tag and lane
  for (genvar s = NUM_MSG_STAGES; s < AUD_HIST_STAGES; s++) begin : g_lane
    logic wen;
    logic [LANE_AW-1:0] waddr;
    ts_t wdata;

    always_comb begin
      if (walking) begin
        wen   = 1'b1;
        waddr = LANE_AW'(walk_r);
        wdata = '1;
      end else begin
        wen   = chk_valid_r[s];
        waddr = {chk_tag_r[s], chk_lane_r[s]};
        wdata = chk_ts_r[s];
      end
    end

    ut_ram_1r1w #(
        .DEPTH(AUD_LANE_DEPTH),
        .WIDTH(TS_W)
    ) u_table (
        .i_clk  (i_clk),
        .i_wen  (wen),
        .i_waddr(waddr),
        .i_wdata(wdata),
        .i_ren  (i_rd_valid),
        .i_raddr({i_rd_tag, i_rd_lane}),
        .o_rdata(o_ts[s])
    );
  end

`ifndef SYNTHESIS
  logic [NUM_STAGES-1:0] event_valid;

  always_comb begin
    for (int s = 0; s < NUM_STAGES; s++) begin
      event_valid[s] = i_chk[s].valid;
    end
  end

  a_no_event_in_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walking |-> event_valid == '0)
  else $error("ut_audit_history: stage event during the walk after reset");

  a_no_read_in_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walking |-> !i_rd_valid)
  else $error("ut_audit_history: read during the walk after reset");

  a_walk_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(walk_r) <= AUD_WALK_CYCLES)
  else $error("ut_audit_history: walk counter past its end");
`endif

endmodule

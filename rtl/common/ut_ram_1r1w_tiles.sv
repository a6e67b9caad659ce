// One-read one-write array tiled onto platform register-file macros, with a
// hold register on the read side as in the single-port tiles.
module ut_ram_1r1w_tiles
  import ut_ram_tile_pkg::*;
#(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_wen,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_ren,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam int unsigned SEL = pick_rf(DEPTH, WIDTH);
  localparam int unsigned MACRO_DEPTH = RF_DEPTH[SEL];
  localparam int unsigned MACRO_WIDTH = RF_WIDTH[SEL];
  localparam int unsigned MACRO_AW = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = ceil_div(DEPTH, MACRO_DEPTH);
  localparam int unsigned COLS = ceil_div(WIDTH, MACRO_WIDTH);
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_W = COLS * MACRO_WIDTH;

  logic [ROW_W-1:0] wrow;
  logic [ROW_W-1:0] rrow;
  logic [PAD_W-1:0] wdata_pad;
  logic [ROWS-1:0][PAD_W-1:0] rdata_row;
  logic [WIDTH-1:0] rdata_sel;
  logic read_r;
  logic [WIDTH-1:0] hold_r;

  assign wrow = (ROWS > 1) ? ROW_W'(i_waddr >> MACRO_AW) : '0;
  assign rrow = (ROWS > 1) ? ROW_W'(i_raddr >> MACRO_AW) : '0;
  assign wdata_pad = PAD_W'(i_wdata);

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar c = 0; c < COLS; c++) begin : g_col
      ut_ram_macro_rf #(
          .SEL  (SEL),
          .DEPTH(MACRO_DEPTH),
          .WIDTH(MACRO_WIDTH)
      ) u_macro (
          .i_clk  (i_clk),
          .i_wen  (i_wen && (wrow == ROW_W'(r))),
          .i_waddr(MACRO_AW'(i_waddr)),
          .i_wdata(wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
          .i_ren  (i_ren && (rrow == ROW_W'(r))),
          .i_raddr(MACRO_AW'(i_raddr)),
          .o_rdata(rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end

  // Read row select
  if (ROWS > 1) begin : g_row_sel
    logic [ROW_W-1:0] rrow_r;

    always_ff @(posedge i_clk) begin
      if (i_ren) begin
        rrow_r <= rrow;
      end
    end

    assign rdata_sel = rdata_row[rrow_r][WIDTH-1:0];
  end else begin : g_one_row
    assign rdata_sel = rdata_row[0][WIDTH-1:0];
  end

  // Read hold
  always_ff @(posedge i_clk) begin
    read_r <= i_ren;
    if (read_r) begin
      hold_r <= rdata_sel;
    end
  end

  assign o_rdata = read_r ? rdata_sel : hold_r;

endmodule

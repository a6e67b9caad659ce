// Single-port array tiled onto platform macros. The macros drive their
// outputs only in the cycle after a read, so a hold register keeps the last
// read word as the wrapper promises.
module ut_ram_1p_tiles
  import ut_ram_tile_pkg::*;
#(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam int unsigned SEL = pick_sp(DEPTH, WIDTH);
  localparam int unsigned MACRO_DEPTH = SP_DEPTH[SEL];
  localparam int unsigned MACRO_WIDTH = SP_WIDTH[SEL];
  localparam int unsigned MACRO_AW = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = ceil_div(DEPTH, MACRO_DEPTH);
  localparam int unsigned COLS = ceil_div(WIDTH, MACRO_WIDTH);
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_W = COLS * MACRO_WIDTH;

  logic [ROW_W-1:0] row;
  logic [MACRO_AW-1:0] row_addr;
  logic [PAD_W-1:0] wdata_pad;
  logic [ROWS-1:0][PAD_W-1:0] rdata_row;
  logic [WIDTH-1:0] rdata_sel;
  logic read_r;
  logic [WIDTH-1:0] hold_r;

  assign row = (ROWS > 1) ? ROW_W'(i_addr >> MACRO_AW) : '0;
  assign row_addr = MACRO_AW'(i_addr);
  assign wdata_pad = PAD_W'(i_wdata);

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar c = 0; c < COLS; c++) begin : g_col
      ut_ram_macro_sp #(
          .SEL  (SEL),
          .DEPTH(MACRO_DEPTH),
          .WIDTH(MACRO_WIDTH)
      ) u_macro (
          .i_clk  (i_clk),
          .i_ce   (i_en && (row == ROW_W'(r))),
          .i_we   (i_we),
          .i_addr (row_addr),
          .i_wdata(wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
          .o_rdata(rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end

  // Read row select
  if (ROWS > 1) begin : g_row_sel
    logic [ROW_W-1:0] row_r;

    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        row_r <= row;
      end
    end

    assign rdata_sel = rdata_row[row_r][WIDTH-1:0];
  end else begin : g_one_row
    assign rdata_sel = rdata_row[0][WIDTH-1:0];
  end

  // Read hold
  always_ff @(posedge i_clk) begin
    read_r <= i_en && !i_we;
    if (read_r) begin
      hold_r <= rdata_sel;
    end
  end

  assign o_rdata = read_r ? rdata_sel : hold_r;

endmodule

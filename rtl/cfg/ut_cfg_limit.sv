// Banked per-instrument position limits. The stage reads every leg of an
// entry in one cycle, from one 1R1W copy per leg that holds both banks; software reads
// a single-port copy of the same contents, so it never takes a stage read
// cycle. A shadow write always replaces a whole entry, so no copy of the
// active entry is needed.
module ut_cfg_limit
  import ut_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Stage read ports, one per leg
    input  logic                       i_rd_en,
    input  slot_t       [NUM_LEGS-1:0] i_rd_slot,
    output inst_limit_t [NUM_LEGS-1:0] o_rd_data,
    input  logic                       i_flip,

    // Software access
    input  logic        i_sw_valid,
    input  logic        i_sw_write,
    input  logic        i_sw_active,
    input  slot_t       i_sw_slot,
    input  inst_limit_t i_sw_wdata,
    output logic        o_sw_done,
    output inst_limit_t o_sw_rdata,

    output logic o_init_done
);

  localparam int unsigned DEPTH = 2 * NUM_INSTRUMENTS;
  localparam int unsigned ADDR_W = SLOT_W + 1;

  logic [NUM_INSTRUMENTS-1:0] sel_r;
  logic [NUM_INSTRUMENTS-1:0] pend_r;
  logic [ADDR_W-1:0] walk_r;
  logic init_done_r;
  logic done_r;

  logic wr_en;
  logic [ADDR_W-1:0] wr_addr;
  inst_limit_t wr_data;
  logic sw_rd_en;
  logic [ADDR_W-1:0] sw_rd_addr;
  logic shadow_wr;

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

  // Shadow writes go to the bank the slot is not reading
  assign shadow_wr = i_sw_valid && i_sw_write && init_done_r;
  assign wr_en = !init_done_r || shadow_wr;
  assign wr_addr = init_done_r ? {!sel_r[i_sw_slot], i_sw_slot} : walk_r;
  assign wr_data = init_done_r ? i_sw_wdata : '0;

  assign sw_rd_en = i_sw_valid && !i_sw_write;
  assign sw_rd_addr = {
    (i_sw_active || !pend_r[i_sw_slot]) ? sel_r[i_sw_slot] : !sel_r[i_sw_slot], i_sw_slot
  };

  // Select and pending vectors
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_r  <= '0;
      pend_r <= '0;
    end else if (i_flip) begin
      sel_r  <= sel_r ^ pend_r;
      pend_r <= '0;
    end else if (shadow_wr) begin
      pend_r[i_sw_slot] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
    end else begin
      done_r <= i_sw_valid;
    end
  end

  // One stage copy per leg, written together
  for (genvar l = 0; l < NUM_LEGS; l++) begin : g_stage
    ut_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(POS_W)
    ) u_stage_ram (
        .i_clk  (i_clk),
        .i_wen  (wr_en),
        .i_waddr(wr_addr),
        .i_wdata(wr_data),
        .i_ren  (i_rd_en),
        .i_raddr({sel_r[i_rd_slot[l]], i_rd_slot[l]}),
        .o_rdata(o_rd_data[l])
    );
  end

  ut_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(POS_W)
  ) u_soft_ram (
      .i_clk  (i_clk),
      .i_en   (wr_en || sw_rd_en),
      .i_we   (wr_en),
      .i_addr (wr_en ? wr_addr : sw_rd_addr),
      .i_wdata(wr_data),
      .o_rdata(o_sw_rdata)
  );

  assign o_sw_done   = done_r;
  assign o_init_done = init_done_r;

`ifndef SYNTHESIS
  a_no_write_on_flip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_flip && shadow_wr));

  a_sw_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sw_valid |-> init_done_r);

  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sw_valid |=> !i_sw_valid);
`endif

endmodule

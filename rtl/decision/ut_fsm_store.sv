// Per-entry RAMs of the pair FSM: serials, two copies of the held
// quantities, group records and release records. The FSM's walk after reset
// zeroes the serials and held quantities.
module ut_fsm_store
  import ut_pkg::*;
  import ut_decision_pkg::*;
  import ut_fsm_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_walk_done,
    input pair_t i_walk_pair,

    // Decision side: reads with the signal, writes in the decision's cycle
    input  logic         i_dec_ren,
    input  pair_t        i_dec_raddr,
    output serial_t      o_serial,
    output leg_qty_t     o_dec_held,
    input  logic         i_dec_wen,
    input  pair_t        i_dec_pair,
    input  logic         i_dec_par,
    input  group_rec_t   i_ref_wdata,
    input  release_rec_t i_rel_wdata,

    // Report side
    input  logic                    i_ref_ren,
    input  pair_t                   i_ref_raddr,
    output group_rec_t              o_ref_rdata,
    input  logic                    i_rel_ren,
    input  logic         [PAIR_W:0] i_rel_raddr,
    output release_rec_t            o_rel_rdata,
    input  logic                    i_held_ren,
    input  pair_t                   i_held_raddr,
    output leg_qty_t                o_held_rdata,
    input  logic                    i_held_wen,
    input  pair_t                   i_held_waddr,
    input  leg_qty_t                i_held_wdata
);

  // The walk writes every address once
  logic serial_wen;
  pair_t serial_waddr;
  serial_t serial_wdata;
  logic held_wen;
  pair_t held_waddr;
  leg_qty_t held_wdata;

  assign serial_wen = i_walk_done ? i_dec_wen : 1'b1;
  assign serial_waddr = i_walk_done ? i_dec_pair : i_walk_pair;
  assign serial_wdata = i_walk_done ? o_serial + 1'b1 : '0;
  assign held_wen = i_walk_done ? i_held_wen : 1'b1;
  assign held_waddr = i_walk_done ? i_held_waddr : i_walk_pair;
  assign held_wdata = i_walk_done ? i_held_wdata : '0;

  ut_ram_1r1w #(
      .DEPTH(NUM_PAIRS),
      .WIDTH(SERIAL_W)
  ) u_serial_ram (
      .i_clk  (i_clk),
      .i_wen  (serial_wen && i_rst_n),
      .i_waddr(serial_waddr),
      .i_wdata(serial_wdata),
      .i_ren  (i_dec_ren),
      .i_raddr(i_dec_raddr),
      .o_rdata(o_serial)
  );

  // Two copies of the held quantities: one for decisions, one for reports
  ut_ram_1r1w #(
      .DEPTH(NUM_PAIRS),
      .WIDTH($bits(leg_qty_t))
  ) u_held_dec_ram (
      .i_clk  (i_clk),
      .i_wen  (held_wen && i_rst_n),
      .i_waddr(held_waddr),
      .i_wdata(held_wdata),
      .i_ren  (i_dec_ren),
      .i_raddr(i_dec_raddr),
      .o_rdata(o_dec_held)
  );

  ut_ram_1r1w #(
      .DEPTH(NUM_PAIRS),
      .WIDTH($bits(leg_qty_t))
  ) u_held_rpt_ram (
      .i_clk  (i_clk),
      .i_wen  (held_wen && i_rst_n),
      .i_waddr(held_waddr),
      .i_wdata(held_wdata),
      .i_ren  (i_held_ren && i_rst_n),
      .i_raddr(i_held_raddr),
      .o_rdata(o_held_rdata)
  );

  ut_ram_1r1w #(
      .DEPTH(NUM_PAIRS),
      .WIDTH($bits(group_rec_t))
  ) u_ref_ram (
      .i_clk  (i_clk),
      .i_wen  (i_dec_wen && i_rst_n),
      .i_waddr(i_dec_pair),
      .i_wdata(i_ref_wdata),
      .i_ren  (i_ref_ren && i_rst_n),
      .i_raddr(i_ref_raddr),
      .o_rdata(o_ref_rdata)
  );

  // Release records, two an entry, addressed by the parity of the serial
  ut_ram_1r1w #(
      .DEPTH(2 * NUM_PAIRS),
      .WIDTH($bits(release_rec_t))
  ) u_rel_ram (
      .i_clk  (i_clk),
      .i_wen  (i_dec_wen && i_rst_n),
      .i_waddr({i_dec_par, i_dec_pair}),
      .i_wdata(i_rel_wdata),
      .i_ren  (i_rel_ren && i_rst_n),
      .i_raddr(i_rel_raddr),
      .o_rdata(o_rel_rdata)
  );

endmodule

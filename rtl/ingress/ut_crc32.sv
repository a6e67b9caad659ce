// Ethernet CRC-32 over one port word a cycle, with a residue check on the last word
module ut_crc32
  import ut_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_valid,
    input  logic              i_first,
    input  logic [FEED_W-1:0] i_data,
    input  logic [KEEP_W-1:0] i_keep,
    input  logic              i_last,
    output logic              o_good
);

  localparam logic [31:0] POLY = 32'hEDB8_8320;
  localparam logic [31:0] INIT = 32'hFFFF_FFFF;
  // Register value after a whole frame including a correct FCS
  localparam logic [31:0] RESIDUE = 32'hDEBB_20E3;

  function automatic logic [31:0] crc_bytes(input logic [31:0] crc, input logic [FEED_W-1:0] data,
                                            input int unsigned nbytes);
    logic [31:0] c;
    c = crc;
    for (int unsigned b = 0; b < KEEP_W; b++) begin
      if (b < nbytes) begin
        for (int unsigned i = 0; i < 8; i++) begin
          c = (c >> 1) ^ ((c[0] ^ data[8*b+i]) ? POLY : 32'h0);
        end
      end
    end
    return c;
  endfunction

  logic [31:0] crc_r;
  logic [31:0] crc_in;
  logic [31:0] crc_1;
  logic [31:0] crc_2;
  logic [31:0] crc_3;
  logic [31:0] crc_4;
  logic [31:0] crc_last;

  assign crc_in = i_first ? INIT : crc_r;

  // One next value per byte count, picked by keep on the last word
  assign crc_1  = crc_bytes(crc_in, i_data, 1);
  assign crc_2  = crc_bytes(crc_in, i_data, 2);
  assign crc_3  = crc_bytes(crc_in, i_data, 3);
  assign crc_4  = crc_bytes(crc_in, i_data, 4);

  always_comb begin
    casez (i_keep)
      4'b1???: crc_last = crc_4;
      4'b01??: crc_last = crc_3;
      4'b001?: crc_last = crc_2;
      default: crc_last = crc_1;
    endcase
  end

  assign o_good = (crc_last == RESIDUE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crc_r <= INIT;
    end else if (i_valid) begin
      crc_r <= crc_4;
    end
  end

  // Checks
  a_keep_lane0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_last |-> i_keep[0]);

endmodule

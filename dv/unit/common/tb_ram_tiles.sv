// A tiled RAM on the gate-level macro models beside the behavioural wrapper,
// both driven with the same random traffic and compared after every cycle
module tb_ram_tiles #(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned WIDTH = 36,
    parameter bit REGFILE = 1'b0,
    parameter int unsigned CYCLES = 4000,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   checks,
    output int   errors
);

  logic en;
  logic we;
  logic [ADDR_W-1:0] addr;
  logic [ADDR_W-1:0] raddr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] tiled_rdata;
  logic [WIDTH-1:0] array_rdata;

  if (REGFILE) begin : g_regfile
    ut_ram_1r1w_tiles #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_tiled (
        .i_clk  (clk),
        .i_wen  (en && we),
        .i_waddr(addr),
        .i_wdata(wdata),
        .i_ren  (en),
        .i_raddr(raddr),
        .o_rdata(tiled_rdata)
    );

    ut_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_array (
        .i_clk  (clk),
        .i_wen  (en && we),
        .i_waddr(addr),
        .i_wdata(wdata),
        .i_ren  (en),
        .i_raddr(raddr),
        .o_rdata(array_rdata)
    );
  end else begin : g_single
    ut_ram_1p_tiles #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_tiled (
        .i_clk  (clk),
        .i_en   (en),
        .i_we   (we),
        .i_addr (addr),
        .i_wdata(wdata),
        .o_rdata(tiled_rdata)
    );

    ut_ram_1p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_array (
        .i_clk  (clk),
        .i_en   (en),
        .i_we   (we),
        .i_addr (addr),
        .i_wdata(wdata),
        .o_rdata(array_rdata)
    );
  end

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  bit compare;

  initial begin
    compare = 1'b0;
    done = 1'b0;
    checks = 0;
    errors = 0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    raddr = '0;
    wdata = '0;
    wait (start);

    // Fill every word through the write port
    for (int word = 0; word < DEPTH; word++) begin
      @(negedge clk);
      en = 1'b1;
      we = 1'b1;
      addr = ADDR_W'(word);
      raddr = ADDR_W'(word + 1);
      wdata = random_word();
    end

    // Random reads, writes and idle cycles. The register file's read of the
    // word written in the same cycle is undefined, so its read address moves.
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      en = ($urandom % 4) != 0;
      we = ($urandom % 3) == 0;
      addr = ADDR_W'($urandom % DEPTH);
      raddr = ADDR_W'($urandom % DEPTH);
      if (REGFILE && we && raddr == addr) begin
        raddr = ADDR_W'((32'(raddr) + 1) % DEPTH);
      end
      wdata = random_word();
      @(posedge clk);
      #0.1;
      compare = compare || (en && (REGFILE || !we));
      if (compare) begin
        checks++;
        if (tiled_rdata !== array_rdata) begin
          errors++;
          if (errors <= 5) begin
            $display("tiles %0dx%0d: read %h, array %h", DEPTH, WIDTH, tiled_rdata, array_rdata);
          end
        end
      end
    end

    @(negedge clk);
    en   = 1'b0;
    done = 1'b1;
  end

endmodule

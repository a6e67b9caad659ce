module tb_common;
  logic clk = 0;
  always #1 clk = ~clk;
  logic rst_n;
  int errors = 0, checks = 0;
  // multiplier
  logic signed [27:0] a;
  logic signed [27:0] b;
  logic signed [55:0] p1, p3, p5;
  ut_mult #(
      .A_W(28),
      .B_W(28),
      .STAGES(1)
  ) m1 (
      .i_clk(clk),
      .i_a  (a),
      .i_b  (b),
      .o_p  (p1)
  );
  ut_mult #(
      .A_W(28),
      .B_W(28),
      .STAGES(3)
  ) m3 (
      .i_clk(clk),
      .i_a  (a),
      .i_b  (b),
      .o_p  (p3)
  );
  ut_mult #(
      .A_W(28),
      .B_W(28),
      .STAGES(5)
  ) m5 (
      .i_clk(clk),
      .i_a  (a),
      .i_b  (b),
      .o_p  (p5)
  );
  logic signed [55:0] hist[$];
  // fifo
  logic push, pop, full, empty;
  logic [7:0] wd, rd;
  logic [3:0] cnt;
  ut_fifo #(
      .DEPTH(5),
      .WIDTH(8)
  ) f (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_push (push),
      .i_wdata(wd),
      .o_full (full),
      .i_pop  (pop),
      .o_rdata(rd),
      .o_empty(empty),
      .o_count(cnt)
  );
  byte unsigned q[$];
  // rams
  logic en, we;
  logic [9:0] addr;
  logic [39:0] wdata, rdata, rdata2;
  logic ren;
  logic [9:0] raddr;
  ut_ram_1p #(
      .DEPTH(1024),
      .WIDTH(40)
  ) r1 (
      .i_clk(clk),
      .i_en(en),
      .i_we(we),
      .i_addr(addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );
  ut_ram_1r1w #(
      .DEPTH(1024),
      .WIDTH(40)
  ) r2 (
      .i_clk  (clk),
      .i_wen  (en & we),
      .i_waddr(addr),
      .i_wdata(wdata),
      .i_ren  (ren),
      .i_raddr(raddr),
      .o_rdata(rdata2)
  );
  logic [39:0] ref_mem[1024];
  // tiled rams on the macro models, one of each new tile shape
  localparam int NUM_TILED = 6;
  logic tiles_start;
  logic [NUM_TILED-1:0] tiles_done;
  int tiles_checks[NUM_TILED];
  int tiles_errors[NUM_TILED];
  tb_ram_tiles #(
      .DEPTH  (1024),
      .WIDTH  (36),
      .REGFILE(1'b0)
  ) t_sp_1024x36 (
      .clk   (clk),
      .start (tiles_start),
      .done  (tiles_done[0]),
      .checks(tiles_checks[0]),
      .errors(tiles_errors[0])
  );
  tb_ram_tiles #(
      .DEPTH  (1024),
      .WIDTH  (224),
      .REGFILE(1'b0)
  ) t_sp_1024x224 (
      .clk   (clk),
      .start (tiles_start),
      .done  (tiles_done[1]),
      .checks(tiles_checks[1]),
      .errors(tiles_errors[1])
  );
  tb_ram_tiles #(
      .DEPTH  (512),
      .WIDTH  (267),
      .REGFILE(1'b0)
  ) t_sp_512x267 (
      .clk   (clk),
      .start (tiles_start),
      .done  (tiles_done[2]),
      .checks(tiles_checks[2]),
      .errors(tiles_errors[2])
  );
  tb_ram_tiles #(
      .DEPTH  (512),
      .WIDTH  (404),
      .REGFILE(1'b1)
  ) t_rf_512x404 (
      .clk   (clk),
      .start (tiles_start),
      .done  (tiles_done[3]),
      .checks(tiles_checks[3]),
      .errors(tiles_errors[3])
  );
  tb_ram_tiles #(
      .DEPTH  (1024),
      .WIDTH  (60),
      .REGFILE(1'b1)
  ) t_rf_1024x60 (
      .clk   (clk),
      .start (tiles_start),
      .done  (tiles_done[4]),
      .checks(tiles_checks[4]),
      .errors(tiles_errors[4])
  );
  tb_ram_tiles #(
      .DEPTH  (2048),
      .WIDTH  (32),
      .REGFILE(1'b0)
  ) t_sp_2048x32 (
      .clk   (clk),
      .start (tiles_start),
      .done  (tiles_done[5]),
      .checks(tiles_checks[5]),
      .errors(tiles_errors[5])
  );
  initial begin
    tiles_start = 0;
    rst_n = 0;
    push = 0;
    pop = 0;
    en = 0;
    we = 0;
    ren = 0;
    a = 0;
    b = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1;
    for (int i = 0; i < 400; i++) begin
      @(negedge clk);
      a = $urandom;
      b = $urandom;
      if (i % 7 == 0) a = -28'sd134217728;
      if (i % 11 == 0) b = -1;
      hist.push_front(56'(a) * 56'(b));
      if (hist.size() > 6) void'(hist.pop_back());
      // the product of inputs set now is checked STAGES cycles later
      @(posedge clk);
      #0.1;
      if (hist.size() > 1) begin
        checks++;
        if (p1 !== hist[0]) begin
          errors++;
          $display("p1 %0d vs %0d", p1, hist[0]);
        end
      end
      if (hist.size() > 3) begin
        checks++;
        if (p3 !== hist[2]) begin
          errors++;
          $display("p3 %h vs %h a=%h b=%h", p3, hist[2], a, b);
        end
      end
      if (hist.size() > 5) begin
        checks++;
        if (p5 !== hist[4]) begin
          errors++;
          $display("p5 mismatch");
        end
      end
    end
    for (int i = 0; i < 2000; i++) begin
      @(negedge clk);
      push = !full && ($urandom % 2);
      pop  = !empty && ($urandom % 2);
      wd   = $urandom;
      if (pop) begin
        checks++;
        if (rd !== q[0]) errors++;
        void'(q.pop_front());
      end
      if (push) q.push_back(wd);
      @(posedge clk);
      #0.1;
      push = 0;
      pop  = 0;
      checks++;
      if (cnt != q.size()) errors++;
    end
    for (int i = 0; i < 1024; i++) begin
      @(negedge clk);
      en = 1;
      we = 1;
      addr = i;
      wdata = {$urandom, 8'(i)};
      ref_mem[i] = wdata;
    end
    @(negedge clk);
    en = 0;
    we = 0;
    for (int i = 0; i < 3000; i++) begin
      int ra;
      @(negedge clk);
      ra = $urandom % 1024;
      en = 1;
      we = ($urandom % 3 == 0);
      addr = $urandom % 1024;
      wdata = {$urandom, 8'(i)};
      ren = 1;
      raddr = ra;
      if (we && addr == ra) raddr = ra ^ 1;
      begin
        automatic logic [39:0] exp1 = ref_mem[addr];
        automatic logic [39:0] exp2 = ref_mem[raddr];
        automatic bit rd1 = !we;
        if (we) ref_mem[addr] = wdata;
        @(posedge clk);
        #0.1;
        en  = 0;
        ren = 0;
        if (rd1) begin
          checks++;
          if (rdata !== exp1) errors++;
        end
        checks++;
        if (rdata2 !== exp2) errors++;
        @(posedge clk);
        #0.1;
        if (rd1) begin
          checks++;
          if (rdata !== exp1) errors++;
        end
      end
    end
    tiles_start = 1;
    wait (&tiles_done);
    for (int t = 0; t < NUM_TILED; t++) begin
      checks += tiles_checks[t];
      errors += tiles_errors[t];
    end
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors) $fatal(1, "fail");
    $finish;
  end
endmodule

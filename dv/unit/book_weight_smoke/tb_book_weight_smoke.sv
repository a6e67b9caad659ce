// Smoke bench of the weight pipeline and the mid vectors, used while
// building them
module tb_book_weight_smoke;
  import ut_pkg::*;

  localparam int SAMPLES = 200000;

  logic clk = 1'b0;
  bbo_qty_t bid_qty;
  bbo_qty_t ask_qty;
  weight_t weight;
  price_t bid;
  price_t ask;
  weight_t mid_weight;
  logic weighted;
  wmid_t [1:0] mid_vec;

  int checks = 0;
  int errors = 0;
  longint worst = 0;
  int saturated = 0;

  always #1 clk = !clk;

  ut_book_weight dut_weight (
      .i_clk    (clk),
      .i_bid_qty(bid_qty),
      .i_ask_qty(ask_qty),
      .o_weight (weight)
  );

  ut_book_mid dut_mid (
      .i_bid     (bid),
      .i_ask     (ask),
      .i_weight  (mid_weight),
      .i_weighted(weighted),
      .o_mid_vec (mid_vec)
  );

  // The specification's steps, with the reciprocal from a division
  function automatic longint spec_weight(longint bq, longint aq);
    longint sum, diff, norm_sum, norm_diff, index, recip, product, rounded;
    int position;
    int shift;
    position = 0;
    for (int b = 0; b < 32; b++) if (((bq | aq) >> b) & 1) position = b;
    sum = bq + aq;
    diff = bq - aq;
    shift = position - 12;
    if (shift >= 0) begin
      norm_sum  = sum >> shift;
      norm_diff = diff >>> shift;
    end else begin
      norm_sum  = sum << -shift;
      norm_diff = diff << -shift;
    end
    index = norm_sum >> 3;
    recip = ((longint'(1) << 25) / (2 * index + 1) + 1) >> 1;
    product = norm_diff * recip;
    rounded = (product + (1 << 13)) >>> 14;
    if (rounded > 4096) rounded = 4096;
    if (rounded < -4096) rounded = -4096;
    return rounded;
  endfunction

  function automatic longint draw_qty(int position);
    longint value;
    value = (longint'(1) << position) | (longint'($urandom()) & ((longint'(1) << position) - 1));
    return value;
  endfunction

  longint expected[$];
  longint sums[$];
  longint diffs[$];

  initial begin
    for (int n = 0; n < SAMPLES + 2; n++) begin
      longint bq, aq;
      int kind;
      kind = $urandom_range(0, 3);
      bq = draw_qty($urandom_range(0, 31));
      case (kind)
        0: aq = draw_qty($urandom_range(0, 31));
        1: aq = $urandom_range(1, 15);
        2: aq = bq - (bq >> $urandom_range(1, 31)) + $urandom_range(0, 3);
        default: aq = ((longint'(1) << $urandom_range(1, 32)) - 1 - bq);
      endcase
      if (aq <= 0 || aq > 64'hffff_ffff) aq = 1;
      if ($urandom_range(0, 1)) begin
        longint t;
        t  = bq;
        bq = aq;
        aq = t;
      end
      bid_qty = bbo_qty_t'(bq);
      ask_qty = bbo_qty_t'(aq);
      expected.push_back(spec_weight(bq, aq));
      sums.push_back(bq + aq);
      diffs.push_back(bq - aq);

      // Mid vectors, weighted and plain, on values of their own
      bid = price_t'($urandom());
      ask = (n % 3 == 0) ? price_t'(bid + $urandom_range(1, 8)) : price_t'($urandom());
      mid_weight = weight_t'($urandom_range(0, 8192) - 4096);
      weighted = 1'b1;
      #0.5;
      begin
        wmid_t want;
        want = ((wmid_t'(bid) + wmid_t'(ask)) <<< 12) + (wmid_t'(ask) - wmid_t'(bid)) * wmid_t'(mid_weight);
        checks++;
        if (wmid_t'(mid_vec[0] + mid_vec[1]) != want) begin
          errors++;
          if (errors < 10) $display("mid: bid %0d ask %0d u %0d", bid, ask, mid_weight);
        end
      end
      weighted = 1'b0;
      #0.5;
      checks++;
      if ((mid_vec[0] != (wmid_t'(bid) <<< 12)) || (mid_vec[1] != (wmid_t'(ask) <<< 12))) errors++;

      @(posedge clk);
      #0.1;
      if (n >= 1) begin
        longint want_u, err;
        want_u = expected.pop_front();
        err = longint'(weight) * sums[0] - 4096 * diffs[0];
        if (err < 0) err = -err;
        if (err * 1024 / sums[0] > worst) worst = err * 1024 / sums[0];
        checks += 2;
        if (longint'(weight) != want_u) begin
          errors++;
          if (errors < 10) $display("weight: got %0d want %0d", weight, want_u);
        end
        if (err > 8 * sums[0]) errors++;
        if (weight == 4096 || weight == -4096) saturated++;
        void'(sums.pop_front());
        void'(diffs.pop_front());
      end
    end
    $display("checks %0d, errors %0d, worst error %0d/1024 of 2^-12, saturated %0d", checks, errors,
             worst, saturated);
    if (errors != 0) $error("smoke test failed");
    $finish;
  end

endmodule

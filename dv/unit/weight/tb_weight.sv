// Weight pipeline and mid vectors of the book
`timescale 1ns / 1ps

module tb_weight;
  import ut_pkg::*;
  import wmid_ref_pkg::*;

  localparam int unsigned LATENCY = 2;
  localparam longint unsigned WATCHDOG_CYCLES = 400_000;
  localparam longint QTY_MAX = (longint'(1) << BBO_QTY_W) - 1;
  localparam longint PRICE_MIN = -(longint'(1) << (PRICE_W - 1));
  localparam longint PRICE_MAX = (longint'(1) << (PRICE_W - 1)) - 1;

  // One cycle of the weight stream. An idle cycle drives zero quantities,
  // whose weight is not defined, and is not checked.
  typedef struct {
    bbo_qty_t bid_qty;
    bbo_qty_t ask_qty;
    bit idle;
    price_t bid;
    price_t ask;
    bit weighted;
  } vec_t;

  logic clk;
  bbo_qty_t bid_qty;
  bbo_qty_t ask_qty;
  weight_t weight_out;
  price_t mid_bid;
  price_t mid_ask;
  weight_t mid_weight;
  logic mid_weighted;
  wmid_t [1:0] mid_vec;

  ut_book_weight dut_weight (
      .i_clk    (clk),
      .i_bid_qty(bid_qty),
      .i_ask_qty(ask_qty),
      .o_weight (weight_out)
  );

  ut_book_mid dut_mid (
      .i_bid     (mid_bid),
      .i_ask     (mid_ask),
      .i_weight  (mid_weight),
      .i_weighted(mid_weighted),
      .o_mid_vec (mid_vec)
  );

  longint unsigned cycle;
  int passed;
  int failed;
  int weight_fd;
  int wmid_fd;

  // Case counts
  int weights_checked;
  int holds;
  int idles;
  int saturated_pos;
  int saturated_neg;
  int sign_pos;
  int sign_neg;
  int sign_zero;
  int mids_weighted;
  int mids_plain;
  int rows_dumped;

  vec_t cases[$];
  vec_t pipe[$];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s (cycle %0d)", what, cycle);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Mid vectors
  // ---------------------------------------------------------------------------
  function automatic void check_mid(price_t bid, price_t ask, weight_t u, bit weighted,
                                    string what);
    if (weighted) begin
      wmid_t want = wmid_t'(wmid(bid, ask, u));
      mids_weighted++;
      check(vec_sum(mid_vec) == want, $sformatf(
            "%s: weighted mid of bid %0d ask %0d u %0d\n  got  %0d (vectors %0d %0d)\n  want %0d",
            what, bid, ask, u, vec_sum(mid_vec), mid_vec[0], mid_vec[1], want));
    end else begin
      wmid_t want_bid = wmid_t'(bid) <<< MID_FRAC;
      wmid_t want_ask = wmid_t'(ask) <<< MID_FRAC;
      mids_plain++;
      check(mid_vec[0] == want_bid && mid_vec[1] == want_ask, $sformatf(
            "%s: plain vectors of bid %0d ask %0d (u %0d)\n  got  %0d %0d\n  want %0d %0d",
            what, bid, ask, u, mid_vec[0], mid_vec[1], want_bid, want_ask));
    end
  endfunction

  task automatic drive_mid(price_t bid, price_t ask, weight_t u, bit weighted, string what);
    @(negedge clk);
    mid_bid = bid;
    mid_ask = ask;
    mid_weight = u;
    mid_weighted = weighted;
    #0.5;
    check_mid(bid, ask, u, weighted, what);
  endtask

  // ---------------------------------------------------------------------------
  // Weight stream
  // ---------------------------------------------------------------------------
  function automatic bbo_qty_t qty_below(int bits);
    longint limit = (longint'(1) << bits) - 1;
    return bbo_qty_t'($urandom_range(0, 32'hFFFF_FFFF) & limit);
  endfunction

  // A quantity whose leading one is at bit p
  function automatic bbo_qty_t qty_at(int p);
    return bbo_qty_t'((longint'(1) << p) | longint'(qty_below(p)));
  endfunction

  function automatic bbo_qty_t qty_random();
    randcase
      3: return bbo_qty_t'($urandom());
      3: return qty_at($urandom_range(0, BBO_QTY_W - 1));
      1: return bbo_qty_t'($urandom_range(1, 20));
      1: return bbo_qty_t'(QTY_MAX);
    endcase
    return '0;
  endfunction

  // A quote for the mid: narrow or wide, anywhere in the price range
  function automatic void quote_random(output price_t bid, output price_t ask);
    longint lo;
    longint spread;
    randcase
      4: spread = $urandom_range(1, 4);
      2: spread = $urandom_range(5, 1000);
      1: spread = longint'($urandom()) + 1;
      1: spread = PRICE_MAX - PRICE_MIN;
    endcase
    if (spread > PRICE_MAX - PRICE_MIN) spread = PRICE_MAX - PRICE_MIN;
    randcase
      2: lo = PRICE_MIN + $urandom_range(0, 3);
      2: lo = PRICE_MAX - spread - $urandom_range(0, 3);
      4: lo = PRICE_MIN + longint'($urandom()) % (PRICE_MAX - PRICE_MIN - spread + 1);
      1: lo = -longint'(spread / 2);
    endcase
    if (lo < PRICE_MIN) lo = PRICE_MIN;
    if (lo + spread > PRICE_MAX) lo = PRICE_MAX - spread;
    bid = price_t'(lo);
    ask = price_t'(lo + spread);
  endfunction

  function automatic void add(longint bid_qty, longint ask_qty);
    vec_t v;
    if (bid_qty < 0 || ask_qty < 0 || bid_qty > QTY_MAX || ask_qty > QTY_MAX ||
        (bid_qty | ask_qty) == 0) begin
      $fatal(1, "case %0d %0d outside the quantity range", bid_qty, ask_qty);
    end
    v.bid_qty = bbo_qty_t'(bid_qty);
    v.ask_qty = bbo_qty_t'(ask_qty);
    v.idle = 1'b0;
    quote_random(v.bid, v.ask);
    v.weighted = ($urandom_range(0, 7) != 0);
    cases.push_back(v);
  endfunction

  function automatic void add_both(longint x, longint y);
    add(x, y);
    add(y, x);
  endfunction

  function automatic void build_cases(int random_count);
    longint equal[] = '{1, 2, 3, 5, 4095, 4096, 4097, 8191};
    longint lopsided[] = '{2047, 2048, 2049, 2050, 4095, 4096, 65535, 1 << 20, (1 << 20) - 1};
    longint even[] = '{1, 2, 1000, 4095, 4096, 1 << 20, (longint'(1) << 31) - 1};

    // Equal quantities
    foreach (equal[i]) add(equal[i], equal[i]);
    for (int p = 0; p < BBO_QTY_W; p++) begin
      longint q = longint'(qty_at(p));
      add(q, q);
      add(longint'(1) << p, longint'(1) << p);
    end
    add(QTY_MAX, QTY_MAX);

    // One side at 1, the other at its limit
    add_both(1, QTY_MAX);
    add_both(2, QTY_MAX);
    add_both(QTY_MAX - 1, QTY_MAX);

    // Every leading-one position of bq | aq, in both orders
    for (int p = 0; p < BBO_QTY_W; p++) begin
      longint top = longint'(1) << p;
      add_both(top, 1);
      add_both(2 * top - 1, 1);
      add_both(top, top - 1 > 0 ? top - 1 : 1);
      add_both(longint'(qty_at(p)), longint'(qty_below(p)) | 1);
      add_both(longint'(qty_at(p)), longint'(qty_at(p)));
      if (p > 0) add_both(longint'(qty_at(p)), longint'(qty_at($urandom_range(0, p - 1))));
    end

    // Sums just below and at each power of two
    for (int k = 1; k <= BBO_QTY_W + 1; k++) begin
      for (int below = 0; below < 2; below++) begin
        longint sum = (longint'(1) << k) - below;
        for (int s = 0; s < 4; s++) begin
          longint lo = sum > QTY_MAX ? sum - QTY_MAX : 1;
          longint hi = sum - 1 > QTY_MAX ? QTY_MAX : sum - 1;
          longint bq;
          if (lo > hi) continue;
          case (s)
            0: bq = lo;
            1: bq = hi;
            2: bq = sum / 2;
            default: bq = lo + longint'($urandom()) % (hi - lo + 1);
          endcase
          if (bq < lo) bq = lo;
          if (bq > hi) bq = hi;
          add(bq, sum - bq);
        end
      end
    end
    add_both(QTY_MAX, QTY_MAX - 1);

    // Books lopsided past 2,048 to 1, where the clamp can act
    add_both(1_048_574, 1);
    add_both(1_048_575, 1);
    add_both(2_097_150, 2);
    foreach (lopsided[i]) add_both(lopsided[i], 1);
    for (int n = 0; n < 300; n++) begin
      longint low = $urandom_range(1, 64);
      longint ratio = 2040 + $urandom_range(0, 1 << 20);
      longint big = low * ratio;
      if (big > QTY_MAX) big = QTY_MAX;
      add_both(big, low);
    end

    // Sign of u near an even book
    foreach (even[i]) begin
      add_both(even[i] + 1, even[i]);
      add_both(even[i] + 2, even[i]);
    end
    add_both(QTY_MAX, QTY_MAX - 2);
    for (int n = 0; n < 200; n++) begin
      longint q = longint'(qty_random());
      longint d = $urandom_range(1, 3);
      if (q + d > QTY_MAX) q = QTY_MAX - d;
      if (q == 0) q = 1;
      add_both(q + d, q);
    end

    // Random books
    for (int n = 0; n < random_count; n++) begin
      longint bq = longint'(qty_random());
      longint aq = longint'(qty_random());
      if ((bq | aq) == 0) bq = 1;
      add(bq, aq);
    end

    // Books near the largest error of the table
    add_both(2_167_144_447, 9_699_329);
    add_both(135_446_703, 607_919);
    add_both(8_267, 38);
  endfunction

  // Check the output of the vector driven LATENCY cycles before, then drive
  // the next one. The mid takes the weight as it leaves the pipeline.
  task automatic step(vec_t v);
    vec_t old;
    @(negedge clk);
    if (pipe.size() == LATENCY) begin
      old = pipe.pop_front();
      if (!old.idle) begin
        longint raw = weight_raw(old.bid_qty, old.ask_qty);
        weight_t want = weight(old.bid_qty, old.ask_qty);
        weights_checked++;
        check(weight_out == want, $sformatf(
              "weight of bq %0d aq %0d\n  got  %0d\n  want %0d (before the clamp %0d)",
              old.bid_qty, old.ask_qty, weight_out, want, raw));
        if (raw > 4096) saturated_pos++;
        if (raw < -4096) saturated_neg++;
        if (want > 0) sign_pos++;
        else if (want < 0) sign_neg++;
        else sign_zero++;
        $fdisplay(weight_fd, "%0d %0d %0d", old.bid_qty, old.ask_qty, weight_out);
        mid_bid = old.bid;
        mid_ask = old.ask;
        mid_weight = weight_out;
        mid_weighted = old.weighted;
        #0.5;
        check_mid(old.bid, old.ask, weight_out, old.weighted, "weight stream");
        if (old.weighted) begin
          rows_dumped++;
          $fdisplay(wmid_fd, "%0d %0d %0d %0d %0d", old.bid, old.ask, old.bid_qty, old.ask_qty,
                    vec_sum(mid_vec));
        end
      end
    end
    bid_qty = v.bid_qty;
    ask_qty = v.ask_qty;
    pipe.push_back(v);
  endtask

  function automatic vec_t idle_vec();
    vec_t v;
    v = '{bid_qty: '0, ask_qty: '0, idle: 1'b1, bid: '0, ask: '0, weighted: 1'b0};
    return v;
  endfunction

  task automatic flush();
    repeat (LATENCY) step(idle_vec());
  endtask

  // Every case back to back, one new book a cycle
  task automatic test_back_to_back();
    foreach (cases[i]) step(cases[i]);
    flush();
  endtask

  // The same cases with the inputs held for some cycles or idle between them
  task automatic test_hold_idle();
    foreach (cases[i]) begin
      step(cases[i]);
      randcase
        4: ;
        1: begin
          repeat ($urandom_range(1, 3)) step(cases[i]);
          holds++;
        end
        1: begin
          repeat ($urandom_range(1, 3)) step(idle_vec());
          idles++;
        end
      endcase
    end
    flush();
  endtask

  // ---------------------------------------------------------------------------
  // Mid vectors on their own
  // ---------------------------------------------------------------------------
  task automatic test_mid();
    weight_t edge_weights[$] = '{-4096, -4095, -2731, -2730, -1365, -1, 0, 1, 1365, 2730, 2731,
                                 4095, 4096};
    longint quotes[10][2] = '{
        '{PRICE_MIN, PRICE_MAX},
        '{PRICE_MIN, PRICE_MIN + 1},
        '{PRICE_MAX - 1, PRICE_MAX},
        '{PRICE_MIN, 0},
        '{-1, PRICE_MAX},
        '{-1, 0},
        '{0, 1},
        '{100, 108},
        '{-5, -1},
        '{PRICE_MIN + 1, PRICE_MAX - 1}
    };
    foreach (quotes[q]) begin
      foreach (edge_weights[w]) begin
        drive_mid(price_t'(quotes[q][0]), price_t'(quotes[q][1]), edge_weights[w], 1'b1,
                  "edge mid");
        drive_mid(price_t'(quotes[q][0]), price_t'(quotes[q][1]), edge_weights[w], 1'b0,
                  "edge plain");
      end
    end
    for (int n = 0; n < 20000; n++) begin
      price_t bid;
      price_t ask;
      weight_t u = weight_t'(int'($urandom_range(0, 8192)) - 4096);
      quote_random(bid, ask);
      if ($urandom_range(0, 3) == 0) u = edge_weights[$urandom_range(0, edge_weights.size() - 1)];
      drive_mid(bid, ask, u, $urandom_range(0, 3) != 0, "random mid");
    end
  endtask

  initial begin
    cycle = 0;
    passed = 0;
    failed = 0;
    weights_checked = 0;
    holds = 0;
    idles = 0;
    saturated_pos = 0;
    saturated_neg = 0;
    sign_pos = 0;
    sign_neg = 0;
    sign_zero = 0;
    mids_weighted = 0;
    mids_plain = 0;
    rows_dumped = 0;
    bid_qty = '0;
    ask_qty = '0;
    mid_bid = '0;
    mid_ask = '0;
    mid_weight = '0;
    mid_weighted = 1'b0;
    weight_fd = $fopen("weight_rows.txt", "w");
    wmid_fd = $fopen("wmid_rows.txt", "w");
    if (weight_fd == 0 || wmid_fd == 0) $fatal(1, "cannot open the row files");

    // The first outputs come from a random state and are not checked
    build_cases(20000);
    flush();
    test_back_to_back();
    test_hold_idle();
    test_mid();

    $fclose(weight_fd);
    $fclose(wmid_fd);
    $display("cases %0d, weights checked %0d (%0d holds, %0d idle runs)", cases.size(),
             weights_checked, holds, idles);
    $display("u positive %0d, negative %0d, zero %0d; clamp acted above %0d, below %0d", sign_pos,
             sign_neg, sign_zero, saturated_pos, saturated_neg);
    $display("mids checked: weighted %0d, plain %0d; rows dumped %0d", mids_weighted, mids_plain,
             rows_dumped);
    check(saturated_pos > 0 && saturated_neg > 0, "the clamp acted on both signs");
    check(sign_pos > 0 && sign_neg > 0 && sign_zero > 0, "u of both signs and zero");
    check(holds > 0 && idles > 0, "held and idle inputs");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "weight unit test failed");
    $finish;
  end

endmodule

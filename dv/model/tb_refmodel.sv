// Self-test of the reference model
module tb_refmodel;
  import ut_pkg::*;
  import ut_ref_pkg::*;

  int unsigned passed;
  int unsigned failed;

  localparam leg_mask_t LEG_A = 3'b001;
  localparam leg_mask_t LEG_B = 3'b010;
  localparam leg_mask_t LEG_C = 3'b100;

  task automatic expect_eq(string what, longint got, longint want);
    if (got == want) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s: got %0d, expected %0d", what, got, want);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Estimator replay for the Python checks
  // ---------------------------------------------------------------------------

  // Dump every update early in a run, then every 16th, plus every signal.
  // Every sample of a weighted accuracy run also goes to the trajectory file
  // as one 48-byte record: run and update index (32 bits each), then the
  // mids of legs a, b and c, mu and v (64 bits each). Its first record holds
  // known words, so the check rejects any other word layout or byte order.
  localparam longint TRAJ_MARK = 64'h0123_4567_89AB_CDEF;

  task automatic replay_estimator();
    int in_fd;
    int out_fd;
    int traj_fd;
    string line;
    string tag;
    int run;
    int index;
    int fields;
    int legs;
    longint mid;
    int tradable;
    longint header[10];
    int bid;
    int ask;
    longint bid_qty;
    longint ask_qty;
    ref_pair_cfg_t cfg;
    ref_est_cfg_t est_cfg;
    ref_est_state_t state;
    ref_est_out_t out;
    int unsigned updates;
    int unsigned rows;

    in_fd = $fopen("est_in.txt", "r");
    out_fd = $fopen("est_out.txt", "w");
    traj_fd = $fopen("est_traj_weighted.bin", "wb");
    if (in_fd == 0 || out_fd == 0 || traj_fd == 0) begin
      failed++;
      $display("FAIL estimator replay: cannot open est_in.txt, est_out.txt or est_traj_weighted.bin");
      return;
    end

    $fwrite(traj_fd, "%u%u%u%u%u%u%u", -1, 48, TRAJ_MARK, TRAJ_MARK, TRAJ_MARK, TRAJ_MARK,
            TRAJ_MARK);

    run = -1;
    index = 0;
    updates = 0;
    rows = 0;
    state = '{default: 0};
    while ($fgets(line, in_fd) > 0) begin
      tag = line.substr(0, 0);
      if (tag == "E") break;
      if (tag == "R") begin
        fields = $sscanf(line, "R %d %d %d %d %d %d %d %d %d %d %d", run, header[0], header[1],
                         header[2], header[3], header[4], header[5], header[6], header[7],
                         header[8], header[9]);
        if (fields != 11) begin
          failed++;
          $display("FAIL estimator replay: bad run line %s", line);
          break;
        end
        cfg = '{default: 0};
        cfg.k = 32'(header[0]);
        cfg.beta = int'(header[1]);
        cfg.theta_in = 32'(header[2]);
        cfg.theta_out = 32'(header[3]);
        cfg.seed_var = 64'(header[4]);
        cfg.warm_len = 32'(header[5]);
        cfg.basket = header[7][0];
        cfg.beta_c = int'(header[8]);
        cfg.weighted = header[9][0];
        est_cfg = ref_est_cfg(cfg);
        state = '{default: 0};
        index = 0;
        continue;
      end
      if (tag == "C") begin
        ref_est_clear(state);
        index++;
        continue;
      end
      if (tag == "U") begin
        fields = $sscanf(line, "U %d %d %d", legs, mid, tradable);
        if (fields != 3) begin
          failed++;
          $display("FAIL estimator replay: bad update line %s", line);
          break;
        end
        mid = half_mid(mid);
      end else if (tag == "W") begin
        fields = $sscanf(line, "W %d %d %d %d %d %d", legs, bid, ask, bid_qty, ask_qty, tradable);
        if (fields != 6) begin
          failed++;
          $display("FAIL estimator replay: bad weighted update line %s", line);
          break;
        end
        mid = ref_wmid(bid, ask, bid_qty, ask_qty);
      end else begin
        failed++;
        $display("FAIL estimator replay: unknown line %s", line);
        break;
      end
      out = ref_est_update(state, est_cfg, leg_mask_t'(legs), mid, tradable[0]);
      if (index < 2048 || index % 16 == 0 || out.sig != SIG_NONE)
        $fdisplay(out_fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", run, index, out.sampled,
                  out.seeding, int'(out.sig), out.d, out.d2, state.mu, state.v, state.w);
      if (out.sampled && header[6] != 0 && cfg.weighted) begin
        $fwrite(traj_fd, "%u%u%u%u%u%u%u", run, index, state.mid_a, state.mid_b, state.mid_c,
                state.mu, state.v);
        rows++;
      end
      index++;
      updates++;
    end
    $fclose(in_fd);
    $fclose(out_fd);
    $fclose(traj_fd);
    $display("estimator replay: %0d updates over %0d runs, %0d weighted trajectory rows", updates,
             run + 1, rows);
  endtask

  // ---------------------------------------------------------------------------
  // Hand-worked estimator cases
  // ---------------------------------------------------------------------------

  // Plain mid of a sum in half ticks
  function automatic longint half_mid(longint half_ticks);
    return half_ticks <<< MID_FRAC;
  endfunction

  // Hand-case configuration: k 2 and a seed variance of 1 half tick squared
  function automatic ref_pair_cfg_t hand_cfg(int beta, int unsigned theta_in,
                                             int unsigned theta_out, bit basket = 1'b0,
                                             int beta_c = 0, bit weighted = 1'b0);
    ref_pair_cfg_t cfg = '{default: 0};
    cfg.basket = basket;
    cfg.weighted = weighted;
    cfg.beta = beta;
    cfg.beta_c = beta_c;
    cfg.k = 2;
    cfg.theta_in = theta_in;
    cfg.theta_out = theta_out;
    cfg.seed_var = 256;
    return cfg;
  endfunction

  // Legs a and b of a basket into a fresh state, then leg c, which seeds it
  task automatic seed_basket(ref ref_est_state_t state, input ref_est_cfg_t est_cfg,
                             input longint mid_a, longint mid_b, longint mid_c,
                             string before_c, string seeding, output ref_est_out_t out);
    state = '{default: 0};
    void'(ref_est_update(state, est_cfg, LEG_A, mid_a, 1'b1));
    out = ref_est_update(state, est_cfg, LEG_B, mid_b, 1'b1);
    expect_eq(before_c, out.sampled, 0);
    out = ref_est_update(state, est_cfg, LEG_C, mid_c, 1'b1);
    expect_eq(seeding, out.seeding, 1);
  endtask

  // beta 1.0, k 2, theta_in 2.0, theta_out 1.0, seed variance 1 half tick squared.
  // Seed at s = 100 half ticks, then leg a moves by 4 half ticks: d = 4, d2 = 16,
  // entry needs 4 * 1, so a short-spread entry fires.
  task automatic hand_estimator();
    ref_est_cfg_t est_cfg = ref_est_cfg(hand_cfg(4096, 32, 16));
    ref_est_state_t state;
    ref_est_out_t out;

    expect_eq("theta_in2", est_cfg.theta_in2, 1024);
    expect_eq("theta_out2", est_cfg.theta_out2, 256);

    state = '{default: 0};
    out = ref_est_update(state, est_cfg, LEG_B, half_mid(100), 1'b1);
    expect_eq("one leg, no sample", out.sampled, 0);
    out = ref_est_update(state, est_cfg, LEG_A, half_mid(200), 1'b1);
    expect_eq("seeding sample", out.seeding, 1);
    expect_eq("seed mu", state.mu, 64'sd409600 <<< 12);
    expect_eq("seed v", longint'(state.v), 64'sd1 <<< 24);
    expect_eq("seed signal", out.sig, SIG_NONE);

    out = ref_est_update(state, est_cfg, LEG_A, half_mid(204), 1'b1);
    expect_eq("d", out.d, 16384);
    expect_eq("d2", longint'(out.d2), 64'sd1 <<< 28);
    expect_eq("rhs_in", longint'(out.rhs_in), 64'sd1 <<< 26);
    expect_eq("short entry", out.sig, SIG_ENTER_SHORT);
    expect_eq("mu after", state.mu, (64'sd409600 <<< 12) + (64'sd1 <<< 24));
    expect_eq("v after", longint'(state.v), 79691776);
    expect_eq("w after", state.w, 1);

    // Same move back down: e = -3/4 of the step from the new mean, long entry
    out = ref_est_update(state, est_cfg, LEG_A, half_mid(196), 1'b1);
    expect_eq("d down", out.d, -20480);
    expect_eq("long entry", out.sig, SIG_ENTER_LONG);

    // Untradable update moves the state but fires nothing
    out = ref_est_update(state, est_cfg, LEG_A, half_mid(300), 1'b0);
    expect_eq("untradable", out.sig, SIG_NONE);
    expect_eq("untradable still sampled", out.sampled, 1);

    // Saturated deviation: mean moves by the exact e
    state = '{default: 0};
    void'(ref_est_update(state, est_cfg, LEG_B, half_mid(0), 1'b1));
    void'(ref_est_update(state, est_cfg, LEG_A, half_mid(-(64'sd1 <<< 32)), 1'b1));
    out = ref_est_update(state, est_cfg, LEG_A, half_mid((64'sd1 <<< 32) - 1), 1'b1);
    expect_eq("saturated d", out.d, D_MAX);
    expect_eq("exact e", out.e, ((64'sd1 <<< 33) - 1) <<< 24);

    // A clear reseeds on the next sample
    ref_est_clear(state);
    out = ref_est_update(state, est_cfg, LEG_A, half_mid(10), 1'b1);
    expect_eq("cleared, one leg", out.sampled, 0);
    out = ref_est_update(state, est_cfg, LEG_B, half_mid(10), 1'b1);
    expect_eq("reseeded", out.seeding, 1);
    expect_eq("reseed mu", state.mu, 0);
  endtask


  // Basket with beta_b 1.0 and beta_c -1.0 (a butterfly's wings on b and c),
  // k 2. No sample until leg c has arrived; then s = 200 - 100 + 50 half
  // ticks. Legs a and c on one instrument take one update and one sample,
  // which moves s by twice the step.
  task automatic hand_basket_estimator();
    ref_pair_cfg_t cfg = hand_cfg(4096, 32, 16, 1'b1, -4096);
    ref_est_cfg_t est_cfg = ref_est_cfg(cfg);
    ref_est_state_t state;
    ref_est_out_t out;

    expect_eq("basket beta_c", est_cfg.beta_c, -4096);

    seed_basket(state, est_cfg, half_mid(200), half_mid(100), half_mid(50),
                "two of three legs, no sample", "basket seeding sample", out);
    expect_eq("basket spread", out.s, 150 * 4096);
    expect_eq("basket seed mu", state.mu, 64'sd614400 <<< 12);

    out = ref_est_update(state, est_cfg, LEG_A | LEG_C, half_mid(52), 1'b1);
    expect_eq("legs a and c in one sample", out.sampled, 1);
    expect_eq("both legs stored", state.mid_a + state.mid_c, half_mid(104));
    expect_eq("spread moved by both", out.s, (52 - 100 + 52) * 4096);
    expect_eq("basket d", out.d, (4 - 150) * 4096);
    expect_eq("basket long entry", out.sig, SIG_ENTER_LONG);
    expect_eq("one sample counted", state.w, 1);

    // A pair ignores leg c and its beta
    cfg.basket = 1'b0;
    est_cfg = ref_est_cfg(cfg);
    expect_eq("pair beta_c ignored", est_cfg.beta_c, 0);
    state = '{default: 0};
    void'(ref_est_update(state, est_cfg, LEG_C, half_mid(50), 1'b1));
    void'(ref_est_update(state, est_cfg, LEG_A, half_mid(200), 1'b1));
    out = ref_est_update(state, est_cfg, LEG_B, half_mid(100), 1'b1);
    expect_eq("pair seeds on two legs", out.seeding, 1);
    expect_eq("pair spread", out.s, 100 * 4096);

    // A clear drops all three legs
    cfg.basket = 1'b1;
    est_cfg = ref_est_cfg(cfg);
    ref_est_clear(state);
    void'(ref_est_update(state, est_cfg, LEG_A, half_mid(200), 1'b1));
    out = ref_est_update(state, est_cfg, LEG_B, half_mid(100), 1'b1);
    expect_eq("cleared basket waits for leg c", out.sampled, 0);
  endtask

  // ---------------------------------------------------------------------------
  // Weighted mids
  // ---------------------------------------------------------------------------

  // Weight and mid of every case the generator wrote from its own Python
  // steps, and the model's mids for the NumPy bound check
  task automatic weight_table();
    int in_fd;
    int out_fd;
    longint bid_qty;
    longint ask_qty;
    longint weight;
    longint wmid;
    int bid;
    int ask;
    int unsigned cases = 0;
    int unsigned bad = 0;

    in_fd = $fopen("weight_in.txt", "r");
    out_fd = $fopen("wmid_out.txt", "w");
    if (in_fd == 0 || out_fd == 0) begin
      failed++;
      $display("FAIL weight table: cannot open weight_in.txt or wmid_out.txt");
      return;
    end
    $fdisplay(out_fd, "bid ask bq aq m_w");
    while ($fscanf(in_fd, "%d %d %d %d %d %d", bid_qty, ask_qty, weight, bid, ask, wmid) == 6) begin
      longint got_weight = ref_weight(bid_qty, ask_qty);
      longint got_wmid = ref_wmid(bid, ask, bid_qty, ask_qty);
      cases++;
      if (got_weight != weight || got_wmid != wmid) begin
        bad++;
        if (bad <= 10)
          $display("FAIL weight of bq %0d aq %0d: u %0d m_w %0d, Python gives u %0d m_w %0d",
                   bid_qty, ask_qty, got_weight, got_wmid, weight, wmid);
      end
      $fdisplay(out_fd, "%0d %0d %0d %0d %0d", bid, ask, bid_qty, ask_qty, got_wmid);
    end
    $fclose(in_fd);
    $fclose(out_fd);
    expect_eq("weight table read", cases > 1000, 1);
    expect_eq("weight table mismatches", bad, 0);
    $display("weight table: %0d cases", cases);
  endtask

  // Worked by hand from the weighted mid's steps:
  //   bq 255, aq 1: p 7, Sn 256 << 5 = 8192, Dn 254 << 5 = 8128, i 1024,
  //     R = 8188 (2^24 / 2049 = 8188.002), P = 66552064, u = 4062
  //   bq 3, aq 1: p 1, Sn 4 << 11 = 8192, Dn 2 << 11 = 4096, i 1024, R 8188,
  //     P = 33538048, u0 = floor(2047.5) = 2047
  //   bq 1, aq 3: Dn = -4096, P = -33538048, u0 = floor(-2046.5) = -2047
  //   bq 1048574, aq 1: p 19, Sn 8191, i 1023, R 8196, Dn 8191, u0 4097, u 4096
  task automatic hand_weight();
    expect_eq("equal books", ref_weight(7, 7), 0);
    expect_eq("u of 255 to 1", ref_weight(255, 1), 4062);
    expect_eq("u of 3 to 1", ref_weight(3, 1), 2047);
    expect_eq("u of 1 to 3", ref_weight(1, 3), -2047);
    expect_eq("saturated bid side", ref_weight(1048574, 1), 4096);
    expect_eq("saturated ask side", ref_weight(1, 1048574), -4096);
    expect_eq("reciprocal of 512", ref_recip(512), 16368);
    expect_eq("reciprocal of 2047", ref_recip(2047), 4097);
    expect_eq("reciprocal of 1024", ref_recip(1024), 8188);
    // 215.93359375 half ticks
    expect_eq("weighted mid of the example", ref_wmid(100, 108, 255, 1), 884464);
    expect_eq("weighted mid, bid side heavy", ref_wmid(50, 53, 3, 1), 428029);
    expect_eq("weighted mid, negative prices", ref_wmid(-10, -6, 1, 3), -73724);
    expect_eq("plain mid", ref_entry_mid(1'b0, 100, 108, 255, 1), 208 * 4096);
    expect_eq("entry mid of the weighted kind", ref_entry_mid(1'b1, 100, 108, 255, 1), 884464);
  endtask

  // Leg b and then leg a of the examples into a fresh state
  function automatic ref_est_out_t weighted_pair_seed(ref ref_est_state_t state,
                                                      input ref_est_cfg_t est_cfg);
    state = '{default: 0};
    void'(ref_est_update(state, est_cfg, LEG_B, ref_wmid(50, 53, 3, 1), 1'b1));
    return ref_est_update(state, est_cfg, LEG_A, ref_wmid(100, 108, 255, 1), 1'b1);
  endfunction

  // Weighted pair and basket samples from the mids above. beta 1.5 gives
  // beta * m_b / 4096 = 642043.5, which r rounds up to 642044, and beta -1.5
  // gives -642043.5, rounded up to -642043. beta_c -1.0 takes leg c exactly.
  task automatic hand_weighted_sample();
    ref_pair_cfg_t cfg = hand_cfg(6144, 0, 0, 1'b0, 0, 1'b1);
    ref_est_cfg_t est_cfg = ref_est_cfg(cfg);
    ref_est_state_t state;
    ref_est_out_t out;

    out = weighted_pair_seed(state, est_cfg);
    expect_eq("weighted pair seeds", out.seeding, 1);
    expect_eq("weighted pair spread", out.s, 884464 - 642044);
    expect_eq("weighted pair seed mu", state.mu, longint'(884464 - 642044) <<< 12);
    expect_eq("leg a keeps its 45-bit mid", state.mid_a, 884464);

    cfg.beta = -6144;
    est_cfg = ref_est_cfg(cfg);
    out = weighted_pair_seed(state, est_cfg);
    expect_eq("negative hedge rounds up", out.s, 884464 + 642043);

    // Second sample: leg a moves to a plain-looking book, e = s' - s exactly
    out = ref_est_update(state, est_cfg, LEG_A, ref_wmid(100, 108, 1, 1), 1'b1);
    expect_eq("weighted pair second spread", out.s, 208 * 4096 + 642043);
    expect_eq("weighted pair e", out.e, longint'(208 * 4096 - 884464) <<< 12);

    est_cfg = ref_est_cfg(hand_cfg(6144, 0, 0, 1'b1, -4096, 1'b1));
    seed_basket(state, est_cfg, ref_wmid(100, 108, 255, 1), ref_wmid(50, 53, 3, 1),
                ref_wmid(-10, -6, 1, 3), "weighted basket waits for leg c", "weighted basket seeds",
                out);
    expect_eq("weighted basket spread", out.s, 884464 - 642044 - 73724);
  endtask

  // ---------------------------------------------------------------------------
  // Frames
  // ---------------------------------------------------------------------------

  localparam logic [31:0] GROUP_ADDR = 32'hEF01_0101;
  localparam int unsigned UDP_PORT = 5000;

  function automatic void put_le(ref byte unsigned data[$], input longint unsigned value,
                                 input int unsigned bytes);
    for (int i = 0; i < bytes; i++) data.push_back(8'(value >> (8 * i)));
  endfunction

  function automatic void put_be(ref byte unsigned data[$], input longint unsigned value,
                                 input int unsigned bytes);
    for (int i = bytes - 1; i >= 0; i--) data.push_back(8'(value >> (8 * i)));
  endfunction

  function automatic void add_bbo(ref byte unsigned body[$], input int unsigned id,
                                  input int unsigned bid_qty, input int unsigned ask_qty,
                                  input int bid, input int ask);
    put_le(body, {16'd32, 8'd0, 8'(MSG_BBO)}, 4);
    put_le(body, id, 4);
    put_le(body, bid_qty, 4);
    put_le(body, ask_qty, 4);
    put_le(body, 32'(bid), 4);
    put_le(body, 32'(ask), 4);
    put_le(body, 64'h1122_3344_5566_7788, 8);
  endfunction

  function automatic void add_status(ref byte unsigned body[$], input int unsigned id,
                                     input int unsigned state);
    put_le(body, {16'd16, 8'd0, 8'(MSG_STATUS)}, 4);
    put_le(body, id, 4);
    put_le(body, state, 4);
    put_le(body, 0, 4);
  endfunction

  function automatic void add_heartbeat(ref byte unsigned body[$]);
    put_le(body, {16'd8, 8'd0, 8'(MSG_HEARTBEAT)}, 4);
    put_le(body, 0, 4);
  endfunction

  // Whole frame around a packet, words back to back from the start cycle
  function automatic ut_ref_frame make_frame(int unsigned line, seq_t seq, int unsigned count,
                                             byte unsigned body[$], cycle_t start,
                                             bit bad_fcs = 1'b0);
    ut_ref_frame frame = new();
    byte unsigned data[$];
    int unsigned ip_at;
    int unsigned sum;
    logic [31:0] crc;

    put_be(data, 48'h01005E010101, 6);
    put_be(data, 48'h020000000001, 6);
    put_be(data, 16'h0800, 2);
    ip_at = data.size();
    put_be(data, 16'h4500, 2);
    put_be(data, 20 + 8 + 16 + body.size(), 2);
    put_be(data, 0, 4);
    put_be(data, 16'h4011, 2);
    put_be(data, 0, 2);
    put_be(data, 32'h0A00_0001, 4);
    put_be(data, GROUP_ADDR, 4);
    sum = 0;
    for (int i = 0; i < 10; i++) sum += (int'(data[ip_at+2*i]) << 8) | data[ip_at+2*i+1];
    while (sum >> 16 != 0) sum = (sum & 32'hffff) + (sum >> 16);
    data[ip_at+10] = 8'(~sum >> 8);
    data[ip_at+11] = 8'(~sum);
    put_be(data, 1234, 2);
    put_be(data, UDP_PORT, 2);
    put_be(data, 8 + 16 + body.size(), 2);
    put_be(data, 0, 2);
    put_le(data, seq, 8);
    put_le(data, count, 2);
    put_le(data, 0, 6);
    foreach (body[i]) data.push_back(body[i]);
    while (data.size() < 60) data.push_back(8'h00);
    crc = ut_ref_parser::crc32(data, data.size());
    if (bad_fcs) crc = ~crc;
    put_le(data, crc, 4);

    frame.line = line;
    frame.data = data;
    frame.mac_err = 1'b0;
    for (int unsigned word = 0; word < (data.size() + 3) / 4; word++)
      frame.word_cycle.push_back(start + word);
    return frame;
  endfunction

  // ---------------------------------------------------------------------------
  // End-to-end cases
  // ---------------------------------------------------------------------------

  cycle_t apb_cycle;

  task automatic apb(ut_ref_model model, logic [31:0] addr, logic [31:0] data);
    bit error = model.apb_write(addr, data, apb_cycle);
    if (error) begin
      failed++;
      $display("FAIL unexpected pslverr at %h", addr);
    end
    apb_cycle += 3;
  endtask

  // Two instruments (IDs 100 and 200 in slots 1 and 2) in pair 0, beta 1.0,
  // k 2, thresholds 2.0 and 1.0, seed variance 1 half tick squared, size 10
  task automatic configure(ut_ref_model model);
    model.reset(20);
    apb_cycle = 3000;
    model.advance(apb_cycle);
    for (int line = 0; line < 2; line++) begin
      apb(model, 32'h104 + 32'h40 * line, UDP_PORT);
      apb(model, 32'h108 + 32'h40 * line, 1);
      apb(model, 32'h120 + 32'h40 * line, GROUP_ADDR);
      apb(model, 32'h100 + 32'h40 * line, 1);
    end
    apb(model, 32'h010, 200);
    apb(model, 32'h080, 100);
    apb(model, 32'h084, 1 << 16);
    apb(model, 32'h080, 200);
    apb(model, 32'h084, 2 << 16);
    apb(model, 32'h090, 32'h8000_0001);
    apb(model, 32'h090, 32'h8000_0002);
    apb(model, 32'h10004, (2 << 16) | 1);
    apb(model, 32'h10008, 4096);
    apb(model, 32'h1000C, 2);
    apb(model, 32'h10010, (16 << 8) | 32);
    apb(model, 32'h10014, 10);
    apb(model, 32'h10024, 256);
    apb(model, 32'h10000, 1);
    apb(model, 32'h060, 1000);
    apb(model, 32'h064, 100);
    apb(model, 32'h068, 1000);
    apb(model, 32'h18004, 100);
    apb(model, 32'h18008, 100);
    // Legs and beta are structural, so even a first setup needs the pair drained
    apb(model, 32'h200, 1);
    apb(model, 32'h030, 1);
    model.advance(apb_cycle + 50);
    apb_cycle += 50;
    apb(model, 32'h200, 0);
    apb(model, 32'h020, 2);
    apb_cycle += 100;
    model.advance(apb_cycle);
  endtask

  // Commit, and take the drain back once the commit has had 50 cycles
  task automatic commit_drained(ut_ref_model model, logic [31:0] commit);
    apb(model, 32'h030, commit);
    model.advance(apb_cycle + 50);
    apb_cycle += 50;
    apb(model, 32'h200, 0);
    apb_cycle += 100;
    model.advance(apb_cycle);
  endtask

  function automatic ut_ref_frame open_frame(int unsigned line, cycle_t start);
    byte unsigned body[$];
    add_status(body, 100, TRD_OPEN);
    add_status(body, 200, TRD_OPEN);
    add_bbo(body, 200, 5, 5, 99, 101);
    add_bbo(body, 100, 5, 5, 99, 101);
    return make_frame(line, 1000, 4, body, start);
  endfunction

  function automatic ut_ref_frame move_frame(int unsigned line, cycle_t start, bit bad_fcs = 1'b0);
    byte unsigned body[$];
    add_bbo(body, 100, 5, 5, 101, 103);
    return make_frame(line, 1001, 1, body, start, bad_fcs);
  endfunction

  task automatic check_group(ut_ref_group group, order_id_t order_id, cycle_t decisive);
    expect_eq("group order ID", group.order_id, order_id);
    expect_eq("group action", group.action, ACT_ENTER_SHORT);
    expect_eq("group epoch", group.epoch, 1);
    expect_eq("group sequence", group.seq, 1001);
    expect_eq("leg a side", group.side[0], SIDE_SELL);
    expect_eq("leg a price", group.price[0], 101);
    expect_eq("leg a quantity", group.qty[0], 10);
    expect_eq("leg b side", group.side[1], SIDE_BUY);
    expect_eq("leg b price", group.price[1], 101);
    expect_eq("leg b quantity", group.qty[1], 10);
    expect_eq("record leg a bytes 0-3", group.record[0][31:0], order_id);
    expect_eq("record leg b byte 4", group.record[1][39:32], 1);
    expect_eq("record leg a instrument", group.record[0][95:64], 100);
    expect_eq("record leg b slot", group.record[1][303:288], 2);
    expect_eq("decisive cycle", group.decisive_cycle, decisive);
  endtask

  // Both lines carry both packets; B lags by a few cycles. The second packet
  // moves leg a by 4 half ticks and the pair enters short.
  task automatic redundant_lines();
    ut_ref_model model = new();
    ut_ref_burst burst;
    ut_ref_frame frame;
    int unsigned bursts;

    configure(model);
    model.feed_frame(open_frame(0, 4000));
    model.feed_frame(open_frame(1, 4003));
    frame = move_frame(0, 4100);
    model.feed_frame(frame);
    model.feed_frame(move_frame(1, 4104));
    model.advance(5000);

    expect_eq("flush burst", model.pop_burst(burst), 1);
    expect_eq("flush flagged", burst.flush, 1);
    bursts = 0;
    while (model.pop_burst(burst)) begin
      bursts++;
      expect_eq("one group", burst.group.size(), 1);
      expect_eq("burst kept", burst.abort, 0);
      // Ask price of the first BBO: bytes 78 to 81, so word 20
      check_group(burst.group[0], 32'h0000_0000, frame.word_cycle[20]);
    end
    expect_eq("one burst", bursts, 1);
    expect_eq("packets forwarded", model.counter(ST_PKT_FORWARDED), 2);
    expect_eq("duplicates", model.counter(ST_PKT_DUPLICATE), 2);
    expect_eq("decisions", model.counter(ST_DECISIONS), 1);
    expect_eq("pair pending", model.pair_state(0), PST_PENDING);
    expect_eq("open sell on slot 1", model.position(1).open_sell, 10);
    expect_eq("open buy on slot 2", model.position(2).open_buy, 10);

    // Fill both legs; the pair holds a short spread
    model.report('{leg_hi: 0, reject: 0, final_rpt: 1, leg_lo: 0, qty: 10, order_id: 0}, 5100);
    model.report('{leg_hi: 0, reject: 0, final_rpt: 1, leg_lo: 1, qty: 10, order_id: 0}, 5101);
    model.advance(5200);
    expect_eq("pair short", model.pair_state(0), PST_SHORT);
    expect_eq("position slot 1", model.position(1).position, -10);
    expect_eq("position slot 2", model.position(2).position, 10);
    expect_eq("open released", model.position(1).open_sell, 0);
  endtask

  // Commit against a live message's first field. The field's last byte
  // (byte 61) is in word 15 and reaches the arbiter one cycle later, so a
  // COMMIT completing in that cycle or earlier is in force for the message.
  task automatic commit_on_first_field();
    for (int offset = 14; offset <= 17; offset++) begin
      ut_ref_model model = new();
      ut_ref_frame frame;
      epoch_t in_force;
      epoch_t alternative;
      cycle_t done;

      configure(model);
      model.feed_frame(open_frame(0, 4000));
      frame = move_frame(0, 4100);
      model.feed_frame(frame);
      done = frame.word_cycle[15] + offset - 15;
      model.advance(done);
      expect_eq("commit accepted", model.apb_write(32'h030, 2, done), 0);
      model.advance(4300);
      expect_eq("message known", model.message_epoch(1001, 0, in_force, alternative), 1);
      expect_eq($sformatf("epoch with COMMIT at word 15 + %0d", offset - 15), in_force,
                offset <= 16 ? 2 : 1);
      expect_eq("no alternative", alternative, in_force);
      expect_eq("commit in force after the packet", model.active_epoch(), 2);
    end
  endtask

  // Line A's copy of the decisive packet fails its FCS after the group has
  // started; B's copy, captured as standby, is replayed and trades again.
  task automatic standby_replay();
    ut_ref_model model = new();
    ut_ref_burst burst;
    ut_ref_decision records[$];
    string text;

    configure(model);
    model.feed_frame(open_frame(0, 4000));
    model.feed_frame(move_frame(0, 4100, 1'b1));
    model.feed_frame(move_frame(1, 4102));
    model.advance(5000);

    void'(model.pop_burst(burst));
    expect_eq("aborted burst", model.pop_burst(burst), 1);
    expect_eq("abort set", burst.abort, 1);
    expect_eq("aborted group order", burst.group[0].order_id, 0);
    expect_eq("replayed burst", model.pop_burst(burst), 1);
    expect_eq("replay kept", burst.abort, 0);
    expect_eq("replay order ID", burst.group[0].order_id, 1);
    expect_eq("replay frame ID", burst.group[0].frame_id, 2);
    expect_eq("withdrawn", model.counter(ST_PKT_WITHDRAWN), 1);
    // After reset the first packet is taken by resynchronisation, which
    // replays it from the standby buffer
    expect_eq("replayed", model.counter(ST_PKT_REPLAYED), 2);
    expect_eq("bursts aborted", model.counter(ST_ABORT_FRAME), 1);

    // The replayed signal reaches the pair a few cycles after the abort has
    // released it, and the model places both exactly
    expect_eq("no warning", model.pop_warning(text), 0);

    // One log record per outcome, and B's replayed copy is a new BBO
    // header token, so it takes the tag after A's copy
    model.take_log(records);
    expect_eq("log records", records.size(), 2);
    expect_eq("first record aborted", records[0].outcome, OUT_ABORT_FRAME);
    expect_eq("second record sent", records[1].outcome, OUT_SENT);
    expect_eq("replay takes the next tag", records[1].tag, records[0].tag + 1);
    expect_eq("records counted", model.counter(ST_LOG_RECORDS), 2);
    expect_eq("lane of pair 0 on slot 1", records[0].lane, 0);
  endtask

  // A frame one BBO over the Ethernet maximum ends with VRD_LONG and counts
  // as long and as bad on its line
  task automatic long_frame();
    ut_ref_parsed parsed;
    ut_ref_model model = new();
    byte unsigned body[$];
    ut_ref_frame frame;
    line_cfg_t cfg = '0;
    cfg.enable = 1'b1;
    cfg.udp_port = UDP_PORT;
    cfg.group_valid = 8'h01;
    cfg.group_addr[0] = GROUP_ADDR;
    for (int i = 0; i < 45; i++) add_bbo(body, 300, 5, 5, 99, 101);
    frame = make_frame(0, 7, 45, body, 100);
    expect_eq("1502 bytes", frame.data.size(), 1502);
    parsed = ut_ref_parser::parse(frame, cfg);
    expect_eq("45 BBOs fit", parsed.event_q[$].verdict, VRD_GOOD);
    body.delete();
    for (int i = 0; i < 46; i++) add_bbo(body, 300, 5, 5, 99, 101);
    frame = make_frame(0, 7, 46, body, 100);
    expect_eq("1534 bytes", frame.data.size(), 1534);
    parsed = ut_ref_parser::parse(frame, cfg);
    expect_eq("46 BBOs are too long", parsed.event_q[$].verdict, VRD_LONG);

    configure(model);
    model.feed_frame(make_frame(0, 1000, 46, body, 4000));
    model.advance(6000);
    expect_eq("long frame counted", model.counter(ST_A_LONG_FRAMES), 1);
    expect_eq("and bad", model.counter(ST_A_BAD_FRAMES), 1);
  endtask

  // A packet lost on both lines: the window expires and one packet is lost
  task automatic gap_expiry();
    ut_ref_model model = new();
    byte unsigned body[$];

    configure(model);
    model.feed_frame(open_frame(0, 4000));
    add_status(body, 100, TRD_OPEN);
    model.feed_frame(make_frame(0, 1002, 1, body, 4100));
    model.advance(6000);
    expect_eq("gap opened", model.counter(ST_GAP_OPENED), 1);
    expect_eq("gap expired", model.counter(ST_GAP_EXPIRED), 1);
    expect_eq("lost count", model.lost_count(), 1);
    expect_eq("forwarded", model.counter(ST_PKT_FORWARDED), 2);
  endtask

  // The held short spread exits when the spread comes back to its mean,
  // then cools down once both legs have filled
  task automatic exit_and_cooldown();
    ut_ref_model model = new();
    ut_ref_burst burst;
    ut_ref_decision decision;
    byte unsigned body[$];

    configure(model);
    model.feed_frame(open_frame(0, 4000));
    model.feed_frame(move_frame(0, 4100));
    model.advance(4300);
    model.report('{leg_hi: 0, reject: 0, final_rpt: 1, leg_lo: 0, qty: 10, order_id: 0}, 4400);
    model.report('{leg_hi: 0, reject: 0, final_rpt: 1, leg_lo: 1, qty: 10, order_id: 0}, 4401);
    add_bbo(body, 100, 5, 5, 100, 101);
    model.feed_frame(make_frame(0, 1002, 1, body, 4500));
    model.advance(5000);

    void'(model.pop_burst(burst));
    void'(model.pop_burst(burst));
    expect_eq("exit burst", model.pop_burst(burst), 1);
    expect_eq("exit action", burst.group[0].action, ACT_EXIT);
    expect_eq("exit order ID", burst.group[0].order_id, 1);
    expect_eq("exit leg a buys", burst.group[0].side[0], SIDE_BUY);
    expect_eq("exit leg a price", burst.group[0].price[0], 101);
    expect_eq("exit leg a quantity", burst.group[0].qty[0], 10);
    expect_eq("exit leg b sells", burst.group[0].side[1], SIDE_SELL);
    expect_eq("exit leg b price", burst.group[0].price[1], 99);
    model.report('{leg_hi: 0, reject: 0, final_rpt: 0, leg_lo: 0, qty: 4, order_id: 1}, 5100);
    model.report('{leg_hi: 0, reject: 0, final_rpt: 1, leg_lo: 0, qty: 6, order_id: 1}, 5101);
    model.report('{leg_hi: 0, reject: 0, final_rpt: 1, leg_lo: 1, qty: 10, order_id: 1}, 5102);
    model.report('{leg_hi: 0, reject: 0, final_rpt: 1, leg_lo: 1, qty: 10, order_id: 1}, 5103);
    model.advance(5200);
    expect_eq("cooldown", model.pair_state(0), PST_COOLDOWN);
    expect_eq("flat slot 1", model.position(1).position, 0);
    expect_eq("flat slot 2", model.position(2).position, 0);
    expect_eq("decisions logged", model.num_decisions(), 2);
    void'(model.pop_decision(decision));
    expect_eq("entry sent", decision.outcome, OUT_SENT);
  endtask

  // Kill set over APB while the entry's burst waits for its verdict
  task automatic kill_mid_burst();
    ut_ref_model model = new();
    ut_ref_burst burst;
    ut_ref_decision decision;
    byte unsigned body[$];
    logic [31:0] data;
    bit error;

    configure(model);
    model.feed_frame(open_frame(0, 4000));
    add_bbo(body, 100, 5, 5, 101, 103);
    for (int i = 0; i < 20; i++) add_heartbeat(body);
    model.feed_frame(make_frame(0, 1001, 21, body, 4100));
    model.advance(4150);
    expect_eq("kill write", model.apb_write(32'h020, 1, 4150), 0);
    model.advance(4400);

    void'(model.pop_burst(burst));
    expect_eq("killed burst", model.pop_burst(burst), 1);
    expect_eq("killed abort", burst.abort, 1);
    expect_eq("killed flag", burst.killed, 1);
    expect_eq("no more bursts", model.pop_burst(burst), 0);
    expect_eq("pair flat after kill", model.pair_state(0), PST_FLAT);
    expect_eq("open released", model.position(1).open_sell, 0);
    expect_eq("kill abort counted", model.counter(ST_ABORT_KILL), 1);
    void'(model.pop_decision(decision));
    expect_eq("kill outcome", decision.outcome, OUT_ABORT_KILL);
    void'(model.apb_read(32'h040, 4400, data, error));
    expect_eq("kill interrupt", data[IRQ_KILL], 1);
  endtask

  // The port is stalled when one message makes two pairs enter. The first
  // group's first beat is loaded and joins the burst; the second waits in
  // the queue. Kill set in the stall ends nothing until the port takes the
  // waiting beat in cycle 4300: the aborting beat is loaded in that cycle,
  // the waiting group is removed in the next and is on o_out in 4302, and
  // the burst's member follows in 4303.
  task automatic kill_stalled_port();
    ut_ref_model model = new();
    ut_ref_burst burst;
    ut_ref_decision decision;

    configure(model);
    apb(model, 32'h200, 2);
    apb(model, 32'h10044, (1 << 16) | 2);
    apb(model, 32'h10048, 4096);
    apb(model, 32'h1004C, 2);
    apb(model, 32'h10050, (16 << 8) | 32);
    apb(model, 32'h10054, 10);
    apb(model, 32'h10064, 256);
    apb(model, 32'h10040, 1);
    apb(model, 32'h090, 32'h8001_1001);
    apb(model, 32'h090, 32'h8001_1002);
    apb(model, 32'h030, 2);
    apb_cycle += 50;
    apb(model, 32'h200, 0);
    model.advance(apb_cycle);
    model.ord_ready(3900, 1'b0);
    model.feed_frame(open_frame(0, 4000));
    model.feed_frame(move_frame(0, 4100));
    for (cycle_t cycle = 4000; cycle < 4170; cycle++) model.advance(cycle);
    expect_eq("kill write", model.apb_write(32'h020, 1, 4170), 0);
    for (cycle_t cycle = 4170; cycle < 4300; cycle++) begin
      model.ord_ready(cycle, 1'b0);
      model.advance(cycle);
    end
    void'(model.pop_burst(burst));
    expect_eq("no abort while stalled", model.pop_burst(burst), 0);
    expect_eq("no outcome while stalled", model.num_decisions(), 0);
    for (cycle_t cycle = 4300; cycle < 4400; cycle++) begin
      model.ord_ready(cycle, 1'b1);
      model.advance(cycle);
    end

    expect_eq("killed burst", model.pop_burst(burst), 1);
    expect_eq("killed flag", burst.killed, 1);
    expect_eq("one member", burst.group.size(), 1);
    expect_eq("member pair", burst.group[0].pair, 0);
    void'(model.pop_decision(decision));
    expect_eq("queued group rejected", decision.outcome, OUT_REJECT);
    expect_eq("queued group pair", decision.pair, 1);
    expect_eq("queued reject reason", decision.reason, REJ_KILL);
    expect_eq("queued reject cycle", decision.cycle, 4302);
    void'(model.pop_decision(decision));
    expect_eq("member aborted", decision.outcome, OUT_ABORT_KILL);
    expect_eq("member behind the reject", decision.cycle, 4303);
    expect_eq("member pair flat", model.pair_state(0), PST_FLAT);
    expect_eq("rejected pair cools down", model.pair_state(1), PST_COOLDOWN);
  endtask

  // Hand-made decision of the given pair on slots 1 and 2 (and 3 for a
  // basket) that risk passes, or refuses for its size, arriving at risk in
  // the given cycle
  function automatic ut_ref_group risk_decision(ut_ref_model model, int unsigned index,
                                                int unsigned legs, bit pass, cycle_t arrival);
    ut_ref_group group = new();
    ut_ref_timed item = new();
    group.order_id = order_id_t'(index << 24);
    group.pair = index;
    group.legs = legs;
    group.action = ACT_ENTER_LONG;
    group.slot = '{1, 2, 3};
    group.side = '{SIDE_BUY, SIDE_SELL, SIDE_SELL};
    group.qty = '{pass ? 1 : 2000, 1, legs == 3 ? 1 : 0};
    group.price = '{101, 99, 99};
    group.mid = '{200, 200, 200};
    item.cycle = arrival;
    item.pair = index;
    item.risk = '{band: 10, max_qty: 1000, gross_limit: 100000, rate: 0, burst: 0};
    item.limit = '{1000, 1000, 1000};
    model.queue_decision(group, item);
    return group;
  endfunction

  // Decisions that pass reach risk one a cycle from cycle 10000 and start
  // every second cycle. The thirteenth, arriving in 10012, is taken because
  // the one that starts in 10012 frees its entry, and the fourteenth,
  // arriving in 10013, finds six still waiting at the end of that cycle and
  // is rejected. The early starts in the odd cycles are all dropped and free
  // nothing. Checked results fall in the even cycles from 10002 on, so the
  // reject leaves in 10015, and the sixteenth's (arriving in 10015) in 10017.
  task automatic risk_queue_timing();
    ut_ref_model model = new();
    ut_ref_decision decision;
    ut_ref_group group[16];
    cycle_t reject_cycle[$];
    configure(model);
    for (int i = 0; i < 16; i++) group[i] = risk_decision(model, i, 2, 1'b1, 10000 + i);
    model.advance(12000);
    while (model.pop_decision(decision))
      if (decision.reason == REJ_RISK_QUEUE) reject_cycle.push_back(decision.cycle);
    expect_eq("risk queue rejects", reject_cycle.size(), 2);
    if (reject_cycle.size() == 2) begin
      expect_eq("first queue reject cycle", reject_cycle[0], 10015);
      expect_eq("second queue reject cycle", reject_cycle[1], 10017);
    end
    expect_eq("thirteenth result", group[12].result_cycle, 10026);
    expect_eq("fifteenth result", group[14].result_cycle, 10028);
  endtask

  // The early-start example of *Decision path*, Timing and initialisation,
  // with cycle 100 of the text at 10100. Four pairs arrive in 10100 to 10103.
  // Every case gives the first three outcomes and the result cycles the text
  // names.
  task automatic early_starts();
    bit pass_case[4][3] = '{'{0, 0, 0}, '{0, 1, 0}, '{0, 1, 1}, '{0, 0, 0}};
    cycle_t result_case[4][4] = '{'{10102, 10103, 10104, 10105}, '{10102, 10103, 10105, 10106},
                                  '{10102, 10103, 10105, 10107}, '{10102, 10103, 10104, 10105}};
    for (int scenario = 0; scenario < 3; scenario++) begin
      ut_ref_model model = new();
      ut_ref_group group[4];
      configure(model);
      for (int i = 0; i < 4; i++)
        group[i] = risk_decision(model, i, 2, i < 3 ? pass_case[scenario][i] : 1'b0, 10100 + i);
      model.advance(11000);
      for (int i = 0; i < 4; i++)
        expect_eq($sformatf("early start case %0d, result of pair %0d", scenario, i),
                  group[i].result_cycle, result_case[scenario][i]);
    end

    // Behind a basket that passes, a pair arriving in 10101 starts early,
    // is dropped in 10102 and starts again in 10103, and one arriving in
    // 10103 starts on arrival
    for (int late = 0; late < 2; late++) begin
      ut_ref_model model = new();
      ut_ref_group basket;
      ut_ref_group behind;
      configure(model);
      basket = risk_decision(model, 0, 3, 1'b1, 10100);
      behind = risk_decision(model, 1, 2, 1'b0, late ? 10103 : 10101);
      model.advance(11000);
      expect_eq("basket result", basket.result_cycle, 10102);
      expect_eq($sformatf("result behind the basket, arrival %0d", late ? 10103 : 10101),
                behind.result_cycle, 10105);
    end

    // With every decision rejected they start one a cycle, so none waits
    // and the queue refuses none
    begin
      ut_ref_model model = new();
      ut_ref_decision decision;
      ut_ref_group group[16];
      int unsigned queue_rejects = 0;
      configure(model);
      for (int i = 0; i < 16; i++) group[i] = risk_decision(model, i, 2, 1'b0, 10000 + i);
      model.advance(12000);
      while (model.pop_decision(decision)) queue_rejects += decision.reason == REJ_RISK_QUEUE;
      expect_eq("queue rejects behind rejects", queue_rejects, 0);
      expect_eq("last of sixteen rejects", group[15].result_cycle, 10017);
    end
  endtask

  // A structural change to an undrained pair refuses the whole commit, and
  // an order above the maximum size is rejected by risk
  task automatic refusals();
    ut_ref_model model = new();
    ut_ref_burst burst;
    ut_ref_decision decision;
    logic [31:0] data;
    bit error;

    configure(model);
    apb(model, 32'h10004, (3 << 16) | 1);
    apb(model, 32'h064, 5);
    apb(model, 32'h030, 2);
    model.advance(apb_cycle + 50);
    void'(model.apb_read(32'h034, apb_cycle + 50, data, error));
    expect_eq("refused status", data[1:0], 2'b10);
    expect_eq("refused counted", model.counter(ST_COMMITS_REFUSED), 1);
    void'(model.apb_read(32'h038, apb_cycle + 50, data, error));
    expect_eq("epoch kept", data, 1);

    // Put the legs back: the pair is no longer structural and the commit passes
    apb_cycle += 50;
    apb(model, 32'h10004, (2 << 16) | 1);
    apb(model, 32'h030, 2);
    model.advance(apb_cycle + 50);
    void'(model.apb_read(32'h038, apb_cycle + 50, data, error));
    expect_eq("epoch moved", data, 2);

    model.feed_frame(open_frame(0, 4000));
    model.feed_frame(move_frame(0, 4100));
    model.advance(4400);
    void'(model.pop_burst(burst));
    expect_eq("no burst", model.pop_burst(burst), 0);
    expect_eq("size reject", model.counter(ST_REJ_SIZE), 1);
    void'(model.pop_decision(decision));
    expect_eq("reject outcome", decision.outcome, OUT_REJECT);
    expect_eq("reject reason", decision.reason, REJ_SIZE);
    expect_eq("reject epoch", decision.epoch, 2);
    expect_eq("entry reject cools down", model.pair_state(0), PST_COOLDOWN);
  endtask

  // Leg b fills only half, out of a zero tolerance: the pair is legged and,
  // with KILL_ON_LEGGED at its reset value, the kill switch trips. A second
  // entry then sees no report at all and times out.
  task automatic legged_and_timeout();
    ut_ref_model model = new();
    logic [31:0] data;
    bit error;

    configure(model);
    model.feed_frame(open_frame(0, 4000));
    model.feed_frame(move_frame(0, 4100));
    model.advance(4300);
    model.report('{leg_hi: 0, reject: 0, final_rpt: 1, leg_lo: 0, qty: 10, order_id: 0}, 4400);
    model.report('{leg_hi: 0, reject: 0, final_rpt: 1, leg_lo: 1, qty: 5, order_id: 0}, 4401);
    model.advance(4500);
    expect_eq("legged pair holds short", model.pair_state(0), PST_SHORT);
    expect_eq("legged flag", model.pair[0].legged, 1);
    expect_eq("legged counted", model.counter(ST_LEGGED), 1);
    expect_eq("legged kills", model.kill(), 1);
    expect_eq("open buy released", model.position(2).open_buy, 0);
    expect_eq("leg b position", model.position(2).position, 5);
    void'(model.apb_read(32'h040, 4500, data, error));
    expect_eq("legged interrupt", data[IRQ_LEGGED], 1);

    // Pending timeout: a fresh model, 100 cycles, no reports
    model = new();
    configure(model);
    apb(model, 32'h014, 100);
    model.advance(apb_cycle);
    model.feed_frame(open_frame(0, 4000));
    model.feed_frame(move_frame(0, 4100));
    model.advance(4200);
    expect_eq("no timeout yet", model.counter(ST_PEND_TIMEOUT), 0);
    expect_eq("kill clear before", model.kill(), 0);
    // The timer starts at the pair's first scan visit after the take and
    // is judged a whole scan later, up to 2 * NUM_PAIRS + 101 cycles on
    model.advance(4400 + 2 * NUM_PAIRS);
    expect_eq("timeout counted", model.counter(ST_PEND_TIMEOUT), 1);
    expect_eq("timeout kills", model.kill(), 1);
    expect_eq("still pending", model.pair_state(0), PST_PENDING);
  endtask

  // The legged group of legged_and_timeout() ends with the report taken in
  // 4401, which waits for its pair's hold and is processed in s = 4410, so
  // KILL_ON_LEGGED decides in 4418. Clearing it there keeps the kill switch
  // clear, and clearing it a cycle later does not.
  task automatic legged_kill_setting();
    for (int unsigned late = 0; late < 2; late++) begin
      ut_ref_model model = new();
      configure(model);
      model.feed_frame(open_frame(0, 4000));
      model.feed_frame(move_frame(0, 4100));
      model.advance(4300);
      model.report('{leg_hi: 0, reject: 0, final_rpt: 1, leg_lo: 0, qty: 10, order_id: 0}, 4400);
      model.report('{leg_hi: 0, reject: 0, final_rpt: 1, leg_lo: 1, qty: 5, order_id: 0}, 4401);
      void'(model.apb_write(32'h018, 0, 4418 + late));
      model.advance(4500);
      expect_eq("legged pair", model.pair[0].legged, 1);
      expect_eq($sformatf("legged kill with KILL_ON_LEGGED cleared in %0d", 4418 + late),
                model.kill(), late);
      if (late) begin
        expect_eq("legged kill not before s + 10", model.kill_at(4419), 0);
        expect_eq("legged kill from s + 10", model.kill_at(4420), 1);
      end
    end
  endtask

  // An update made by the pipe in s with no open quantity behind it enters
  // the FSM's queue in s + 3 and is taken on i_pos in u = s + 4. The engine
  // reads in u + 1 and writes in u + 2, so o_kill is set from u + 4, a cycle
  // later for each of a normal decision start in u + 1 and a reservation
  // write in u + 2. The last case is the specification's example, a pair
  // that starts in u + 1 and writes its two slots in u + 3 and u + 4, so the
  // update is written in u + 5.
  task automatic accounting_kill_cycle();
    for (int unsigned delay = 0; delay < 4; delay++) begin
      ut_ref_model model = new();
      cycle_t made;
      cycle_t taken;
      configure(model);
      made = model.pipe_time + 2;
      taken = made + 4;
      if (delay > 0) model.risk_dec_start[taken + 1] = 1'b1;
      if (delay == 2) model.risk_write_busy[taken + 3] = 1'b1;
      if (delay == 3) begin
        model.risk_write_busy[taken + 3] = 1'b1;
        model.risk_write_busy[taken + 4] = 1'b1;
      end
      model.queue_pos(1, SIDE_BUY, 5, 0, made);
      model.advance(apb_cycle + 200);
      expect_eq($sformatf("accounting kill not before u + %0d", 4 + delay),
                model.kill_at(taken + 3 + delay), 0);
      expect_eq($sformatf("accounting kill from u + %0d", 4 + delay),
                model.kill_at(taken + 4 + delay), 1);
    end
  endtask

  // Position updates on slot 9, which no leg of risk_decision() names, all
  // taken on i_pos in the given cycle (one a cycle from there, in order).
  // Every update but the last has open quantity behind it, and the last
  // sets o_kill two cycles after the engine writes it.
  task automatic engine_updates(ut_ref_model model, cycle_t taken, int unsigned count);
    model.reserve(9, SIDE_BUY, count - 1);
    for (int unsigned i = 0; i < count; i++)
      model.queue_pos(9, SIDE_BUY, 1, 0, taken - POS_PUSH_LAT - 1);
  endtask

  task automatic expect_kill_from(ut_ref_model model, string what, cycle_t cycle);
    expect_eq($sformatf("%s, no kill in %0d", what, cycle - 1), model.kill_at(cycle - 1), 0);
    expect_eq($sformatf("%s, kill from %0d", what, cycle), model.kill_at(cycle), 1);
  endtask

  // An update taken in u = 10100 by an idle engine, with up to two decisions
  // arriving around it. Each row gives legs, pass and arrival of both
  // decisions (no decision for zero legs), their results and the first
  // cycle of o_kill, all as offsets from u.
  task automatic engine_beside_early_starts();
    localparam cycle_t TAKEN = 10100;
    int unsigned table_row[10][9] = '{
      '{0, 0, 0, 0, 0, 0, 0, 0, 4},
      '{2, 0, 1, 0, 0, 0, 3, 0, 5},
      '{2, 1, 1, 0, 0, 0, 3, 0, 7},
      '{2, 1, 0, 0, 0, 0, 2, 0, 6},
      '{2, 0, 0, 2, 0, 1, 2, 3, 5},
      '{2, 0, 0, 2, 1, 1, 2, 3, 7},
      '{2, 1, 0, 2, 0, 1, 2, 4, 6},
      '{2, 0, 0, 3, 0, 1, 2, 3, 5},
      '{2, 0, 0, 3, 1, 1, 2, 3, 8},
      '{2, 1, 0, 3, 0, 1, 2, 4, 6}};
    foreach (table_row[row]) begin
      ut_ref_model model = new();
      ut_ref_group group[2];
      configure(model);
      engine_updates(model, TAKEN, 1);
      for (int i = 0; i < 2; i++)
        if (table_row[row][3 * i] != 0)
          group[i] = risk_decision(model, i, table_row[row][3 * i], table_row[row][3 * i + 1],
                                   TAKEN + table_row[row][3 * i + 2]);
      model.advance(11000);
      for (int i = 0; i < 2; i++)
        if (group[i] != null)
          expect_eq($sformatf("engine row %0d, result of decision %0d", row, i), group[i].result_cycle,
                    TAKEN + table_row[row][6 + i]);
      expect_kill_from(model, $sformatf("engine row %0d", row), TAKEN + table_row[row][8]);
    end
  endtask

  // The four-pair example of early_starts() with four updates taken in
  // 10100 to 10103, and the same with four baskets that are all rejected.
  // The decisions' results are those without the updates, and o_kill comes
  // from the last update.
  task automatic early_starts_busy_engine();
    bit pass_case[3][3] = '{'{0, 0, 0}, '{0, 1, 0}, '{0, 1, 1}};
    cycle_t result_case[3][4] = '{'{10102, 10103, 10104, 10105}, '{10102, 10103, 10105, 10106},
                                  '{10102, 10103, 10105, 10107}};
    cycle_t kill_case[3] = '{10111, 10113, 10115};
    for (int scenario = 0; scenario < 3; scenario++) begin
      ut_ref_model model = new();
      ut_ref_group group[4];
      configure(model);
      engine_updates(model, 10100, 4);
      for (int i = 0; i < 4; i++)
        group[i] = risk_decision(model, i, 2, i < 3 ? pass_case[scenario][i] : 1'b0, 10100 + i);
      model.advance(11000);
      for (int i = 0; i < 4; i++)
        expect_eq($sformatf("busy engine case %0d, result of pair %0d", scenario, i),
                  group[i].result_cycle, result_case[scenario][i]);
      expect_kill_from(model, $sformatf("busy engine case %0d", scenario), kill_case[scenario]);
    end

    for (int count = 1; count <= 4; count += 3) begin
      ut_ref_model model = new();
      ut_ref_group group[4];
      configure(model);
      engine_updates(model, 10100, count);
      for (int i = 0; i < 4; i++) group[i] = risk_decision(model, i, 3, 1'b0, 10100 + i);
      model.advance(11000);
      for (int i = 0; i < 4; i++)
        expect_eq($sformatf("%0d updates behind baskets, result of basket %0d", count, i),
                  group[i].result_cycle, 10102 + i);
      expect_kill_from(model, $sformatf("%0d updates behind baskets", count), count == 1 ? 10107 : 10113);
    end
  endtask

  // A bad frame reserved 10 lots to buy on slot 1 and a good one 5, and the
  // bad frame end leaves risk in e. A release of 15 written in e is judged
  // with the bad frame's 10 lots still there and passes, one written in e + 1
  // is judged without them and sets o_kill from e + 3. The take-back itself
  // sets nothing.
  task automatic takeback_engine_write();
    for (int unsigned late = 0; late < 2; late++) begin
      ut_ref_model model = new();
      ut_ref_group group = new();
      cycle_t frame_end;
      configure(model);
      frame_end = model.pipe_time + 10;
      group.legs = 2;
      group.slot = '{1, 2, 0};
      group.side = '{SIDE_BUY, SIDE_SELL, SIDE_BUY};
      group.qty = '{10, 10, 0};
      model.reserve(1, SIDE_BUY, 15);
      model.reserve(2, SIDE_SELL, 10);
      model.frame_passed[7].push_back(group);
      model.risk_frame_end(7, 1'b0, frame_end);
      expect_eq("take-back leaves the good frame's lots", model.open_buy[1], 5);
      expect_eq("take-back sets no kill", model.kill_at(frame_end + 10), 0);
      model.pos_update(1, SIDE_BUY, 0, 15, frame_end + late);
      expect_eq($sformatf("release written in e + %0d, kill", late), model.kill_at(frame_end + 2 + late),
                late);
      expect_eq("no kill a cycle earlier", model.kill_at(frame_end + 1 + late), 0);
    end
  endtask

  // Pair 0 of configure() becomes a basket with leg c on instrument 300 in
  // slot 3 and beta_c -1.0, so leg c is sold on a short-spread entry with
  // quantity 10. The entry is the same move of leg a as the pair's.
  task automatic configure_basket(ut_ref_model model, int unsigned limit_c);
    logic [31:0] data;
    bit error;
    configure(model);
    apb(model, 32'h080, 300);
    apb(model, 32'h084, 3 << 16);
    apb(model, 32'h090, 32'h8000_0003);
    apb(model, 32'h1800C, limit_c);
    apb(model, 32'h1A000, (1 << 16) | 3);
    apb(model, 32'h1A004, 32'hF000);
    void'(model.apb_read(32'h1A008, apb_cycle, data, error));
    expect_eq("QTY_C", data[23:0], 10);
    expect_eq("BETA_C_NEG", data[31], 1);
    void'(model.apb_read(32'h10038, apb_cycle, data, error));
    expect_eq("leg c is structural", data[1:0], 2'b11);
    void'(model.apb_read(32'h1B000, apb_cycle, data, error));
    expect_eq("active LEG_C before the commit", data, 0);
    apb(model, 32'h200, 1);
    commit_drained(model, 2);
    void'(model.apb_read(32'h1B000, apb_cycle, data, error));
    expect_eq("active LEG_C", data, (1 << 16) | 3);
  endtask

  function automatic ut_ref_frame basket_open_frame(int unsigned line, cycle_t start);
    byte unsigned body[$];
    add_status(body, 100, TRD_OPEN);
    add_status(body, 200, TRD_OPEN);
    add_status(body, 300, TRD_OPEN);
    add_bbo(body, 200, 5, 5, 99, 101);
    add_bbo(body, 100, 5, 5, 99, 101);
    add_bbo(body, 300, 5, 5, 99, 101);
    return make_frame(line, 1000, 6, body, start);
  endfunction

  task automatic basket_entry();
    ut_ref_model model = new();
    ut_ref_burst burst;
    ut_ref_decision records[$];
    ut_ref_group group;
    logic [31:0] data;
    bit error;

    expect_eq("basket window offset 0xC unmapped", model.apb_write(32'h1A00C, 0, 100), 1);
    expect_eq("QTY_C read only", model.apb_write(32'h1A008, 0, 100), 1);
    expect_eq("active basket window read only", model.apb_write(32'h1B000, 0, 100), 1);
    configure_basket(model, 100);
    model.feed_frame(basket_open_frame(0, 4000));
    model.feed_frame(move_frame(0, 4100));
    model.advance(4300);
    void'(model.pop_burst(burst));
    expect_eq("basket burst", model.pop_burst(burst), 1);
    group = burst.group[0];
    expect_eq("basket legs", group.legs, 3);
    expect_eq("basket leg a sells", group.side[0], SIDE_SELL);
    expect_eq("basket leg b buys", group.side[1], SIDE_BUY);
    expect_eq("basket leg c sells", group.side[2], SIDE_SELL);
    expect_eq("basket leg c price", group.price[2], 99);
    expect_eq("basket leg c quantity", group.qty[2], 10);
    expect_eq("record leg c byte 4", group.record[2][39:32], 2);
    expect_eq("record leg c slot", group.record[2][303:288], 3);
    expect_eq("record leg c instrument", group.record[2][95:64], 300);
    expect_eq("open sell on slot 3", model.position(3).open_sell, 10);

    // Every leg final; a report naming leg 3 is dropped
    model.report('{leg_hi: 1, reject: 0, final_rpt: 1, leg_lo: 1, qty: 10, order_id: 0}, 4400);
    model.report('{leg_hi: 0, reject: 0, final_rpt: 1, leg_lo: 0, qty: 10, order_id: 0}, 4410);
    model.report('{leg_hi: 0, reject: 0, final_rpt: 1, leg_lo: 1, qty: 10, order_id: 0}, 4420);
    model.advance(4440);
    expect_eq("pending until leg c", model.pair_state(0), PST_PENDING);
    model.report('{leg_hi: 1, reject: 0, final_rpt: 1, leg_lo: 0, qty: 10, order_id: 0}, 4450);
    model.advance(4500);
    expect_eq("basket short", model.pair_state(0), PST_SHORT);
    expect_eq("basket not legged", model.pair[0].legged, 0);
    expect_eq("position slot 3", model.position(3).position, -10);
    expect_eq("leg 3 unmatched", model.counter(ST_RPT_UNMATCHED), 1);
    model.take_log(records);
    expect_eq("one record", records.size(), 1);
    expect_eq("record legs", records[0].legs, 3);

    // Leg c half filled against a zero tolerance: legged, and the kill trips
    model = new();
    configure_basket(model, 100);
    model.feed_frame(basket_open_frame(0, 4000));
    model.feed_frame(move_frame(0, 4100));
    model.advance(4300);
    model.report('{leg_hi: 0, reject: 0, final_rpt: 1, leg_lo: 0, qty: 10, order_id: 0}, 4400);
    model.report('{leg_hi: 0, reject: 0, final_rpt: 1, leg_lo: 1, qty: 10, order_id: 0}, 4410);
    model.report('{leg_hi: 1, reject: 0, final_rpt: 1, leg_lo: 0, qty: 5, order_id: 0}, 4420);
    model.advance(4500);
    expect_eq("leg c legged", model.pair[0].legged, 1);
    expect_eq("legged basket kills", model.kill(), 1);

    // Kill while the basket's frame is still arriving: legs a and b are on
    // the port and leg c is held, so the burst is cut after leg b
    model = new();
    configure_basket(model, 100);
    model.feed_frame(basket_open_frame(0, 4000));
    begin
      byte unsigned body[$];
      add_bbo(body, 100, 5, 5, 101, 103);
      for (int i = 0; i < 20; i++) add_heartbeat(body);
      model.feed_frame(make_frame(0, 1001, 21, body, 4100));
    end
    model.advance(4150);
    expect_eq("kill write", model.apb_write(32'h020, 1, 4150), 0);
    model.advance(4400);
    void'(model.pop_burst(burst));
    expect_eq("killed basket burst", model.pop_burst(burst), 1);
    expect_eq("killed basket flag", burst.killed, 1);
    expect_eq("cut after leg b", burst.beats, 2);
    model.take_log(records);
    expect_eq("killed basket record", records.size(), 1);
    expect_eq("killed basket outcome", records[0].outcome, OUT_ABORT_KILL);
    expect_eq("killed basket legs", records[0].legs, 3);
    expect_eq("leg c released", model.position(3).open_sell, 0);

    // Leg c over its limit is a position reject
    model = new();
    configure_basket(model, 5);
    model.feed_frame(basket_open_frame(0, 4000));
    model.feed_frame(move_frame(0, 4100));
    model.advance(4300);
    void'(model.pop_burst(burst));
    expect_eq("no basket burst", model.pop_burst(burst), 0);
    expect_eq("leg c position reject", model.counter(ST_REJ_POSITION), 1);
  endtask

  // Pair 0 weighted and pair 1 plain on the same two instruments. WEIGHTED
  // is structural: refused undrained, GEN moves, and each BBO gives each
  // entry its own kind of mid. A bad frame's mids are undone.
  task automatic weighted_entry();
    ut_ref_model model = new();
    ref_pair_mid_t update;
    ref_pair_mid_t updates[$];
    ref_est_state_t state;
    logic [31:0] data;
    bit error;
    byte unsigned body[$];

    configure(model);
    model.keep_pair_mids(1'b1);
    apb(model, 32'h090, 32'h8001_1001);
    apb(model, 32'h090, 32'h8001_1002);
    apb(model, 32'h10044, (2 << 16) | 1);
    apb(model, 32'h10048, 4096);
    apb(model, 32'h1004C, 2);
    apb(model, 32'h10040, 1);
    apb(model, 32'h10000, 3);
    void'(model.apb_read(32'h10000, apb_cycle, data, error));
    expect_eq("shadow CTRL", data, 3);
    void'(model.apb_read(32'h14000, apb_cycle, data, error));
    expect_eq("active CTRL before the commit", data, 1);
    void'(model.apb_read(32'h10038, apb_cycle, data, error));
    expect_eq("WEIGHTED is structural", data[1:0], 2'b11);
    void'(model.apb_read(32'h1002C, apb_cycle, data, error));
    expect_eq("WEIGHTED moves GEN", data, 2);
    apb(model, 32'h030, 2);
    model.advance(apb_cycle + 50);
    void'(model.apb_read(32'h034, apb_cycle + 50, data, error));
    expect_eq("undrained weighted change refused", data[1:0], 2'b10);
    apb_cycle += 50;
    apb(model, 32'h200, 3);
    commit_drained(model, 2);
    void'(model.apb_read(32'h14000, apb_cycle, data, error));
    expect_eq("active CTRL", data, 3);

    add_bbo(body, 200, 3, 1, 50, 53);
    add_bbo(body, 100, 255, 1, 100, 108);
    model.feed_frame(make_frame(0, 1000, 2, body, 4000));
    body.delete();
    add_bbo(body, 100, 1, 255, 100, 108);
    model.feed_frame(make_frame(0, 1001, 1, body, 4100, 1'b1));
    model.advance(4400);
    while (model.pop_pair_mid(update)) updates.push_back(update);
    expect_eq("pair updates", updates.size(), 6);
    if (updates.size() == 6) begin
      expect_eq("first update pair", updates[0].pair, 0);
      expect_eq("first update weighted", updates[0].weighted, 1);
      expect_eq("first update leg", updates[0].legs, LEG_B);
      expect_eq("weighted leg b mid", updates[0].mid, 428029);
      expect_eq("plain leg b mid", updates[1].mid, 103 * 4096);
      expect_eq("plain update pair", updates[1].pair, 1);
      expect_eq("plain update weighted", updates[1].weighted, 0);
      expect_eq("update quantities", {updates[2].bid_qty, updates[2].ask_qty}, {32'd255, 32'd1});
      expect_eq("weighted leg a mid", updates[2].mid, 884464);
      expect_eq("weighted sample", updates[2].sampled, 1);
      expect_eq("plain leg a mid", updates[3].mid, 208 * 4096);
      expect_eq("bad frame's weighted mid", updates[4].mid, 208 * 4096 - 8 * 4062);
      expect_eq("bad frame's sequence", updates[4].seq, 1001);
    end
    state = model.est_state(0);
    expect_eq("weighted leg a after the bad frame", state.mid_a, 884464);
    expect_eq("weighted seed", state.mu, longint'(884464 - 428029) <<< 12);
    state = model.est_state(1);
    expect_eq("plain leg a", state.mid_a, 208 * 4096);
    expect_eq("plain seed", state.mu, longint'(208 - 103) <<< 24);

    // Back to plain: pair 0 reseeds, so leg a alone gives no sample
    apb_cycle = 4500;
    apb(model, 32'h200, 1);
    apb(model, 32'h10000, 1);
    commit_drained(model, 3);
    body.delete();
    add_bbo(body, 100, 255, 1, 101, 109);
    model.feed_frame(make_frame(0, 1002, 1, body, 5000));
    model.advance(5300);
    updates.delete();
    while (model.pop_pair_mid(update)) updates.push_back(update);
    expect_eq("updates after the change", updates.size(), 2);
    if (updates.size() == 2) begin
      expect_eq("pair 0 plain again", updates[0].mid, 210 * 4096);
      expect_eq("pair 0 reseeds", updates[0].sampled, 0);
      expect_eq("pair 1 untouched", updates[1].sampled, 1);
    end
  endtask

  // Parser timing from the feed protocol's example: the count field ends in
  // word 12, so the header reaches the arbiter in the cycle after it, and the
  // first message's first field (bytes 58 to 61) ends in word 15
  task automatic parser_example();
    ut_ref_parsed parsed;
    ut_ref_frame frame = open_frame(0, 100);
    line_cfg_t cfg = '0;
    cfg.enable = 1'b1;
    cfg.udp_port = UDP_PORT;
    cfg.group_valid = 8'h01;
    cfg.group_addr[0] = GROUP_ADDR;
    parsed = ut_ref_parser::parse(frame, cfg);
    expect_eq("header kept", parsed.drop, DROP_NONE);
    expect_eq("header cycle", parsed.event_q[0].cycle, 113);
    expect_eq("first field cycle", parsed.event_q[1].cycle, 116);
    expect_eq("verdict good", parsed.event_q[$].verdict, VRD_GOOD);
    cfg.udp_port = UDP_PORT + 1;
    parsed = ut_ref_parser::parse(frame, cfg);
    expect_eq("port drop", parsed.drop, DROP_UDP_PORT);
    frame.data[20] = 8'h20;
    parsed = ut_ref_parser::parse(frame, cfg);
    expect_eq("fragment drop", parsed.drop, DROP_IP_FRAG);
  endtask

  // Examples given in the specification
  task automatic spec_examples();
    ut_ref_model model = new();
    logic [31:0] data;
    bit error;

    // Token bucket, rate 100 and burst 2
    expect_eq("bucket at 0", model.bucket_ok(0, 100, 2, 0), 1);
    expect_eq("bucket at 10", model.bucket_ok(100, 100, 2, 10), 1);
    expect_eq("bucket at 20", model.bucket_ok(200, 100, 2, 20), 0);
    expect_eq("bucket at 100", model.bucket_ok(200, 100, 2, 100), 1);

    // Derived quantities: SIZE 1000 with beta -2.0
    apb_cycle = 3000;
    model.advance(apb_cycle);
    apb(model, 32'h10014 + 32'h40 * 7, 1000);
    apb(model, 32'h10008 + 32'h40 * 7, 32'hE000);
    void'(model.apb_read(32'h10034 + 32'h40 * 7, apb_cycle, data, error));
    expect_eq("qty_b", data[23:0], 2000);
    expect_eq("beta_neg", data[31], 1);
    void'(model.apb_read(32'h10038 + 32'h40 * 7, apb_cycle, data, error));
    expect_eq("pending and structural", data[1:0], 2'b11);
    expect_eq("K of 17 refused", model.apb_write(32'h1000C, 17, apb_cycle), 1);
    expect_eq("ID register", model.apb_read(32'h000, apb_cycle, data, error), 1);
    expect_eq("ID value", data, 32'h5554_3254);

    // Hedge tolerance: qty_a 100, qty_b 150, tolerance 10
    model.pair[3].cfg_qty_a = 100;
    model.pair[3].cfg_qty_b = 150;
    model.pair[3].cfg_tol = 10;
    model.pair[3].action = ACT_ENTER_LONG;
    model.pair[3].held = '{100, 138, 0};
    model.pair_finish(3, 10000, 10000);
    expect_eq("fills 100 and 138 legged", model.pair[3].legged, 1);
    model.pair[3].held = '{100, 141, 0};
    model.pair_finish(3, 10000, 10000);
    expect_eq("fills 100 and 141 within", model.pair[3].legged, 0);

    // Basket tolerance: quantities 100, 200 and 100, tolerance 10
    model.pair[4].legs_of_group = 3;
    model.pair[4].cfg_qty_a = 100;
    model.pair[4].cfg_qty_b = 200;
    model.pair[4].cfg_qty_c = 100;
    model.pair[4].cfg_tol = 10;
    model.pair[4].action = ACT_ENTER_LONG;
    model.pair[4].held = '{100, 190, 90};
    model.pair_finish(4, 10000, 10000);
    expect_eq("basket fills 100, 190, 90 within", model.pair[4].legged, 0);
    model.pair[4].held = '{100, 190, 89};
    model.pair_finish(4, 10000, 10000);
    expect_eq("basket fills 100, 190, 89 legged", model.pair[4].legged, 1);

    // Legs on one slot: a basket buying 100 on slot 7 with legs a and c and
    // selling 50 there with leg b is a buy of 200 against the limit
    begin
      ut_ref_timed item = new();
      ut_ref_group group = new();
      model.clear_kill(100);
      group.legs = 3;
      group.action = ACT_ENTER_LONG;
      group.slot = '{7, 7, 7};
      group.side = '{SIDE_BUY, SIDE_SELL, SIDE_BUY};
      group.qty = '{100, 50, 100};
      group.price = '{101, 99, 101};
      group.mid = '{200, 200, 200};
      item.group = group;
      item.risk = '{band: 10, max_qty: 1000, gross_limit: 100000, rate: 0, burst: 0};
      item.limit = '{150, 150, 150};
      expect_eq("shared slot over its limit", model.risk_reason(item, 10000), REJ_POSITION);
      item.limit = '{200, 200, 200};
      expect_eq("shared slot at its limit", model.risk_reason(item, 10000), REJ_NONE);
      item.risk.gross_limit = 249;
      expect_eq("gross over three legs", model.risk_reason(item, 10000), REJ_GROSS);

      // The first failing check names the reject, whatever the leg
      item.risk.gross_limit = 100000;
      group.qty[2] = 1001;
      group.price[0] = 150;
      expect_eq("leg c size before leg a band", model.risk_reason(item, 10000), REJ_SIZE);
      group.qty[2] = 100;
      group.price[0] = 101;
      group.price[2] = 150;
      item.limit = '{150, 150, 150};
      expect_eq("leg c band before leg a limit", model.risk_reason(item, 10000), REJ_BAND);
    end

    // Exits on a shared slot: X (slot 3) holds +10 against a limit of 10,
    // and an exit buying 10 X would take it to 20
    begin
      ut_ref_timed item = new();
      ut_ref_group group = new();
      model.position_of[3] = 10;
      group.legs = 2;
      group.action = ACT_EXIT;
      group.slot = '{3, 4, 0};
      group.side = '{SIDE_BUY, SIDE_SELL, SIDE_BUY};
      group.qty = '{10, 10, 0};
      group.price = '{101, 99, 0};
      group.mid = '{200, 200, 0};
      item.group = group;
      item.risk = '{band: 10, max_qty: 1000, gross_limit: 100000, rate: 1, burst: 0};
      item.limit = '{10, 100, 0};
      expect_eq("exit past its limit", model.risk_reason(item, 10000), REJ_POSITION);

      // The same exit from a short X closes leg a, so only leg b counts
      // against the gross limit, and with leg b closing too it passes at the
      // limit
      model.position_of[3] = -10;
      item.risk.gross_limit = 10 + 10 - 1;
      expect_eq("exit opening leg b over gross", model.risk_reason(item, 10000), REJ_GROSS);
      item.risk.gross_limit = 10 + 10;
      expect_eq("exit opening leg b at gross", model.risk_reason(item, 10000), REJ_NONE);
      model.position_of[4] = 10;
      item.risk.gross_limit = 20;
      expect_eq("closing exit at the gross limit", model.risk_reason(item, 10000), REJ_NONE);
      group.action = ACT_ENTER_LONG;
      item.risk.rate = 0;
      expect_eq("entry of the same legs", model.risk_reason(item, 10000), REJ_GROSS);

      // A limit above 2^31 - 1 counts as 2^31 - 1, and gross is exact
      model.position_of[3] = 64'sh7FFF_FFFA;
      model.position_of[4] = 0;
      item.limit = '{32'hFFFF_FFFF, 32'hFFFF_FFFF, 0};
      item.risk.gross_limit = 32'hFFFF_FFFF;
      expect_eq("buy past 2^31 - 1", model.risk_reason(item, 10000), REJ_POSITION);
      group.qty = '{5, 10, 0};
      expect_eq("buy to 2^31 - 1", model.risk_reason(item, 10000), REJ_NONE);
      model.position_of[4] = 64'sh7FFF_FFFF;
      model.position_of[5] = 64'sh7FFF_FFFF;
      expect_eq("gross past 2^32 - 1", model.risk_reason(item, 10000), REJ_GROSS);
      void'(model.apb_read(32'h024, apb_cycle, data, error));
      expect_eq("GROSS read past 2^32 - 1", data, 32'hFFFF_FFFF);
      model.position_of[3] = 0;
      model.position_of[4] = 0;
      model.position_of[5] = 0;

      // An exit that counts no quantity passes above a lowered gross limit,
      // and one whose opening leg has quantity zero counts none either
      group.action = ACT_EXIT;
      group.qty = '{10, 10, 0};
      item.limit = '{100, 100, 0};
      item.risk.rate = 0;
      model.position_of[3] = -10;
      model.position_of[4] = 10;
      model.position_of[5] = 500;
      item.risk.gross_limit = 100;
      expect_eq("closing exit above the gross limit", model.risk_reason(item, 10000), REJ_NONE);
      model.position_of[4] = -10;
      expect_eq("opening exit above the gross limit", model.risk_reason(item, 10000), REJ_GROSS);
      group.qty[1] = 0;
      expect_eq("opening leg of quantity zero", model.risk_reason(item, 10000), REJ_NONE);
      model.position_of[3] = 0;
      model.position_of[4] = 0;
      model.position_of[5] = 0;

      // A side's open quantity stays within 24 bits, even below the limit
      group.action = ACT_ENTER_LONG;
      group.qty = '{10, 10, 0};
      item.limit = '{32'h7FFF_FFFF, 32'h7FFF_FFFF, 0};
      item.risk.gross_limit = 32'hFFFF_FFFF;
      model.open_buy[3] = 24'hFF_FFFF - 10;
      expect_eq("open quantity to 2^24 - 1", model.risk_reason(item, 10000), REJ_NONE);
      model.open_buy[3] = 24'hFF_FFFF - 9;
      expect_eq("open quantity past 2^24 - 1", model.risk_reason(item, 10000), REJ_POSITION);
      model.open_buy[3] = 0;
      model.open_sell[4] = 24'hFF_FFFF - 9;
      expect_eq("sell side past 2^24 - 1", model.risk_reason(item, 10000), REJ_POSITION);
      model.open_sell[4] = 0;
    end
  endtask

  initial begin
    passed = 0;
    failed = 0;
    spec_examples();
    redundant_lines();
    standby_replay();
    gap_expiry();
    exit_and_cooldown();
    kill_mid_burst();
    kill_stalled_port();
    risk_queue_timing();
    early_starts();
    legged_and_timeout();
    legged_kill_setting();
    accounting_kill_cycle();
    engine_beside_early_starts();
    early_starts_busy_engine();
    takeback_engine_write();
    refusals();
    commit_on_first_field();
    parser_example();
    long_frame();
    hand_estimator();
    hand_basket_estimator();
    hand_weight();
    hand_weighted_sample();
    weight_table();
    basket_entry();
    weighted_entry();
    replay_estimator();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $error("reference model self-test failed");
    $finish;
  end

endmodule

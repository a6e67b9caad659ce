// Self-test of the reference model
module tb_refmodel;
  import ut_pkg::*;
  import ut_ref_pkg::*;

  int unsigned passed;
  int unsigned failed;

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

  // Dump every update early in a run, then every 16th, plus every signal
  task automatic replay_estimator();
    int in_fd;
    int out_fd;
    string line;
    string tag;
    int run;
    int index;
    int fields;
    int leg;
    longint mid;
    int tradable;
    longint header[7];
    ref_pair_cfg_t cfg;
    ref_est_cfg_t est_cfg;
    ref_est_state_t state;
    ref_est_out_t out;
    int unsigned updates;

    in_fd = $fopen("est_in.txt", "r");
    out_fd = $fopen("est_out.txt", "w");
    if (in_fd == 0 || out_fd == 0) begin
      failed++;
      $display("FAIL estimator replay: cannot open est_in.txt or est_out.txt");
      return;
    end
    run = -1;
    index = 0;
    updates = 0;
    state = '{default: 0};
    while ($fgets(line, in_fd) > 0) begin
      tag = line.substr(0, 0);
      if (tag == "E") break;
      if (tag == "R") begin
        fields = $sscanf(line, "R %d %d %d %d %d %d %d %d", run, header[0], header[1], header[2],
                         header[3], header[4], header[5], header[6]);
        if (fields != 8) begin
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
        est_cfg = ref_est_cfg(cfg);
        state = '{default: 0};
        index = 0;
      end else if (tag == "C") begin
        ref_est_clear(state);
        index++;
      end else if (tag == "U") begin
        fields = $sscanf(line, "U %d %d %d", leg, mid, tradable);
        if (fields != 3) begin
          failed++;
          $display("FAIL estimator replay: bad update line %s", line);
          break;
        end
        out = ref_est_update(state, est_cfg, leg[0], mid, tradable[0]);
        if (index < 2048 || index % 16 == 0 || out.sig != SIG_NONE)
          $fdisplay(out_fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", run, index, out.sampled,
                    out.seeding, int'(out.sig), out.d, out.d2, state.mu, state.v, state.w);
        index++;
        updates++;
      end
    end
    $fclose(in_fd);
    $fclose(out_fd);
    $display("estimator replay: %0d updates over %0d runs", updates, run + 1);
  endtask

  // ---------------------------------------------------------------------------
  // Hand-worked estimator cases
  // ---------------------------------------------------------------------------

  // beta 1.0, k 2, theta_in 2.0, theta_out 1.0, seed variance 1 half tick squared.
  // Seed at s = 100 half ticks, then leg a moves by 4 half ticks: d = 4, d2 = 16,
  // entry needs 4 * 1, so a short-spread entry fires.
  task automatic hand_estimator();
    ref_pair_cfg_t cfg;
    ref_est_cfg_t est_cfg;
    ref_est_state_t state;
    ref_est_out_t out;

    cfg = '{default: 0};
    cfg.beta = 4096;
    cfg.k = 2;
    cfg.theta_in = 32;
    cfg.theta_out = 16;
    cfg.seed_var = 256;
    est_cfg = ref_est_cfg(cfg);
    expect_eq("theta_in2", est_cfg.theta_in2, 1024);
    expect_eq("theta_out2", est_cfg.theta_out2, 256);

    state = '{default: 0};
    out = ref_est_update(state, est_cfg, 1'b1, 100, 1'b1);
    expect_eq("one leg, no sample", out.sampled, 0);
    out = ref_est_update(state, est_cfg, 1'b0, 200, 1'b1);
    expect_eq("seeding sample", out.seeding, 1);
    expect_eq("seed mu", state.mu, 64'sd409600 <<< 12);
    expect_eq("seed v", longint'(state.v), 64'sd1 <<< 24);
    expect_eq("seed signal", out.sig, SIG_NONE);

    out = ref_est_update(state, est_cfg, 1'b0, 204, 1'b1);
    expect_eq("d", out.d, 16384);
    expect_eq("d2", longint'(out.d2), 64'sd1 <<< 28);
    expect_eq("rhs_in", longint'(out.rhs_in), 64'sd1 <<< 26);
    expect_eq("short entry", out.sig, SIG_ENTER_SHORT);
    expect_eq("mu after", state.mu, (64'sd409600 <<< 12) + (64'sd1 <<< 24));
    expect_eq("v after", longint'(state.v), 79691776);
    expect_eq("w after", state.w, 1);

    // Same move back down: e = -3/4 of the step from the new mean, long entry
    out = ref_est_update(state, est_cfg, 1'b0, 196, 1'b1);
    expect_eq("d down", out.d, -20480);
    expect_eq("long entry", out.sig, SIG_ENTER_LONG);

    // Untradable update moves the state but fires nothing
    out = ref_est_update(state, est_cfg, 1'b0, 300, 1'b0);
    expect_eq("untradable", out.sig, SIG_NONE);
    expect_eq("untradable still sampled", out.sampled, 1);

    // Saturated deviation: mean moves by the exact e
    state = '{default: 0};
    void'(ref_est_update(state, est_cfg, 1'b1, 0, 1'b1));
    void'(ref_est_update(state, est_cfg, 1'b0, -(64'sd1 <<< 32), 1'b1));
    out = ref_est_update(state, est_cfg, 1'b0, (64'sd1 <<< 32) - 1, 1'b1);
    expect_eq("saturated d", out.d, D_MAX);
    expect_eq("exact e", out.e, ((64'sd1 <<< 33) - 1) <<< 24);

    // A clear reseeds on the next sample
    ref_est_clear(state);
    out = ref_est_update(state, est_cfg, 1'b0, 10, 1'b1);
    expect_eq("cleared, one leg", out.sampled, 0);
    out = ref_est_update(state, est_cfg, 1'b1, 10, 1'b1);
    expect_eq("reseeded", out.seeding, 1);
    expect_eq("reseed mu", state.mu, 0);
  endtask

  initial begin
    passed = 0;
    failed = 0;
    hand_estimator();
    replay_estimator();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $error("reference model self-test failed");
    $finish;
  end

endmodule

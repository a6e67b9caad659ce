// Message tags under random traffic: the allocator hands tags to messages,
// their decisions pass the order builder and the log's queues, and the held
// set of both goes back to the allocator
`timescale 1ns / 1ps
module tb_tags_props;
  import ut_pkg::*;
  import ut_audit_pkg::*;

  localparam int unsigned EPISODES = 16;
  localparam int unsigned EPISODE_CYCLES = 10000;
  localparam int unsigned RISK_DELAY = 16;
  localparam int unsigned HELD_LIMIT = 90;
  localparam int unsigned BLD_ENTRIES = 8 + NUM_PAIRS + 2;
  localparam int unsigned LOG_ENTRIES = 1 + 2 * (AUD_QUEUE_DEPTH + 4);

  // Traffic of the specification: a BBO message every 8 cycles, at most 45
  // in a frame, risk's passes one every 2 cycles for a pair and 3 for a
  // basket, the monitor CHK_DELAY behind. The bound on held tags is worked
  // out in Integrity monitor, Message tags, and exhaustion is every
  // tag but the newest held.
  localparam int unsigned MSG_PERIOD = 8;
  localparam int unsigned FRAME_MSGS = 45;
  localparam int unsigned FRAME_GAP = 20;
  localparam int unsigned SPEC_FRAMES = 24;
  localparam int unsigned HELD_BOUND = 53;
  localparam int unsigned HELD_EXHAUSTED = NUM_MSG_TAGS - 1;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Allocator
  logic take;
  msg_tag_t next_tag;
  msg_tag_vec_t held;

  ut_alloc_formal u_alloc (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_held (held),
      .i_take (take),
      .o_next (next_tag)
  );

  // Builder at its production size
  logic dec_valid;
  dec_t dec;
  logic kill;
  logic ord_ready;
  logic out_valid;
  bld_out_t out;
  msg_tag_vec_t bld_held;

  ut_bld_held_formal #(
      .QUEUE_DEPTH  (8),
      .QUEUE_RESERVE(2),
      .RESULT_DEPTH (4)
  ) u_bld (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_dec_valid(dec_valid),
      .i_dec      (dec),
      .i_kill     (kill),
      .i_ord_ready(ord_ready),
      .o_out_valid(out_valid),
      .o_out      (out),
      .o_tag_held (bld_held)
  );

  // Log queues
  logic enable;
  logic rej_valid;
  risk_rej_t rej;
  ts_t now;
  ts_t chk_through;
  msg_tag_vec_t log_held;

  ut_log_held_formal u_log (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_enable     (enable),
      .i_rej_valid  (rej_valid),
      .i_rej        (rej),
      .i_out_valid  (out_valid),
      .i_out        (out),
      .i_chk_through(chk_through),
      .i_now        (now),
      .o_tag_held   (log_held)
  );

  // Join, as the status unit forms it for the book
  stat_vec_t stat_ev;
  irq_vec_t irq_ev;
  logic init_done;
  logic kill_req;
  logic kill_out;
  logic ord_stall;

  ut_event_map u_map (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_cfg_init_done    (1'b1),
      .i_lookup_init_done (1'b1),
      .i_book_init_done   (1'b1),
      .i_est_init_done    (1'b1),
      .i_risk_init_done   (1'b1),
      .o_init_done        (init_done),
      .i_frame_done       ('0),
      .i_frame_bad        ('0),
      .i_frame_long       ('0),
      .i_drop_valid       ('0),
      .i_drop_reason      ('0),
      .i_arb_stat         ('0),
      .i_lk_stat_miss     (1'b0),
      .i_lk_cmd_done      (1'b0),
      .i_book_stat        ('0),
      .i_fo_wr_done       (1'b0),
      .i_est_stat_stall   (1'b0),
      .i_fsm_stat         ('0),
      .i_fsm_irq          ('0),
      .i_rej_valid        (1'b0),
      .i_rej_reason       (REJ_NONE),
      .i_bld_stat         ('0),
      .i_mon_vio          (1'b0),
      .i_log_stat_record  (1'b0),
      .i_log_stat_overflow(1'b0),
      .i_log_irq          (1'b0),
      .i_fsm_kill_req     (1'b0),
      .i_mon_kill_req     (1'b0),
      .o_kill_req         (kill_req),
      .i_kill             (1'b0),
      .o_kill             (kill_out),
      .i_ord_valid        (1'b0),
      .i_ord_ready        (1'b0),
      .o_ord_stall        (ord_stall),
      .i_bld_tag_held     (bld_held),
      .i_log_tag_held     (log_held),
      .o_tag_held         (held),
      .o_stat_ev          (stat_ev),
      .o_irq_ev           (irq_ev)
  );

  ut_held_props #(
      .NUM_ENTRIES(BLD_ENTRIES + LOG_ENTRIES),
      .COUNTED    (1'b0)
  ) u_join_props (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_held (held),
      .i_count('0),
      .i_valid({u_log.valid, u_bld.valid}),
      .i_tag  ({u_log.tag, u_bld.tag}),
      .i_watch('0)
  );

  // ---------------------------------------------------------------------------
  // Risk: each message's decisions come RISK_DELAY cycles after its header,
  // one a lane, then its frame's end once the frame's last message is done.
  // A token leaves a cycle, a risk reject on its own port.
  // ---------------------------------------------------------------------------
  typedef enum int {
    T_PASS,
    T_REJECT,
    T_FRAME_END,
    T_COMMIT
  } token_e;

  typedef struct {
    int unsigned due;
    token_e kind;
    msg_tag_t tag;
    lane_t lane;
    frame_id_t frame;
    logic good;
    logic basket;
  } token_t;

  token_t tokens[$];
  int unsigned cycle;
  int unsigned since_reset;
  int unsigned since_take;
  int unsigned frame_left;
  logic took;
  frame_id_t frame;
  int unsigned serial;
  logic [NUM_PAIRS-1:0] frame_pairs;

  // Episode settings and the stall counters
  int unsigned header_gap;
  int unsigned ready_pct;
  int unsigned reject_pct;
  int unsigned port_stall;
  int unsigned log_stall;
  int unsigned off_left;
  int unsigned kill_left;

  // Specification traffic: group mix (0 four pairs, 1 two baskets, 2 two
  // pairs and a basket, 3 one pair or basket), messages left in the frame,
  // gap before the next
  int unsigned spec_mix;
  logic spec_mode;
  int unsigned spec_left;
  int unsigned spec_gap;
  int unsigned spec_frames;
  int unsigned spec_stalls;
  int unsigned spec_max[4];
  int unsigned spec_groups[4];

  // Events
  int unsigned takes;
  int unsigned close_takes;
  int unsigned skips;
  int unsigned reuses;
  int unsigned max_held;
  int unsigned passes;
  int unsigned risk_rejects;
  int unsigned lost_outcomes;
  int unsigned lost_rejects;
  int unsigned log_reads;
  int unsigned outcome_kinds[4];
  int unsigned checked_cycles;

  function automatic int unsigned popcount(msg_tag_vec_t v);
    int unsigned n;
    n = 0;
    for (int unsigned t = 0; t < NUM_MSG_TAGS; t++) n += v[t];
    return n;
  endfunction

  // A pair has at most one group in a frame's burst
  function automatic dec_t make_dec(token_t tok);
    dec_t d;
    int unsigned pair;
    d = '0;
    do pair = $urandom_range(NUM_PAIRS - 1); while (frame_pairs[pair]);
    frame_pairs[pair] = 1'b1;
    d.kind = DK_DEC;
    d.order_id = {8'(pair), 24'(serial)};
    d.pair = pair_t'(pair);
    d.action = action_e'($urandom_range(3));
    d.basket = tok.basket;
    for (int unsigned l = 0; l < NUM_LEGS; l++) begin
      d.leg[l].slot = slot_t'($urandom);
      d.leg[l].inst_id = $urandom;
      d.leg[l].qty = qty_t'($urandom_range(1, 1000));
      d.leg[l].price = $urandom;
    end
    d.epoch = epoch_t'($urandom);
    d.trace.seq = {$urandom, $urandom};
    d.trace.msg_idx = msg_idx_t'($urandom);
    d.trace.frame_id = tok.frame;
    d.trace.tag = tok.tag;
    d.trace.lane = tok.lane;
    return d;
  endfunction

  // Drive on the falling edge, and count on the rising one
  always @(negedge clk) begin
    take = 1'b0;
    dec_valid = 1'b0;
    dec = '0;
    rej_valid = 1'b0;
    rej = risk_rej_t'({$urandom, $urandom, $urandom, $urandom, $urandom});

    if (!rst_n) begin
      tokens.delete();
      frame_pairs = '0;
      since_reset = 0;
      since_take  = 3;
      frame_left  = 0;
      took        = 1'b0;
    end else begin
      since_reset++;
      since_take++;

      if (spec_mode) begin
        spec_message();
      end else if ((since_reset >= 4) && (since_take >= 3) && ($urandom_range(
              header_gap
          ) == 0)) begin
        // Headers: none in the first three cycles after reset, then at least
        // three cycles apart, as close as a cut frame allows
        int unsigned lanes;
        take = 1'b1;
        if (took && (since_take == 3)) close_takes++;
        took = 1'b1;
        since_take = 0;
        if (frame_left == 0) frame_left = $urandom_range(1, 4);
        lanes = $urandom_range(0, FANOUT);
        for (int unsigned l = 0; l < lanes; l++) begin
          token_t tok;
          tok.due = cycle + RISK_DELAY + l;
          tok.kind = ($urandom_range(99) < reject_pct) ? T_REJECT : T_PASS;
          tok.tag = next_tag;
          tok.lane = lane_t'(l);
          tok.frame = frame;
          tok.good = 1'b1;
          tok.basket = ($urandom_range(3) == 0);
          tokens.push_back(tok);
        end
        frame_left--;
        if (frame_left == 0) begin
          token_t tok;
          if ($urandom_range(7) == 0) begin
            tok.due   = cycle + RISK_DELAY + FANOUT;
            tok.kind  = T_COMMIT;
            tok.frame = frame;
            tokens.push_back(tok);
          end
          tok.due   = cycle + RISK_DELAY + FANOUT;
          tok.kind  = T_FRAME_END;
          tok.frame = frame;
          tok.good  = ($urandom_range(4) != 0);
          tokens.push_back(tok);
          frame++;
        end
      end

      // Risk's output, one token a cycle in order
      if ((tokens.size() != 0) && (tokens[0].due <= cycle)) begin
        token_t tok;
        tok = tokens.pop_front();
        case (tok.kind)
          T_PASS: begin
            dec_valid = 1'b1;
            dec = make_dec(tok);
            serial++;
            passes++;
          end
          T_REJECT: begin
            rej_valid = 1'b1;
            rej.order_id = {8'($urandom_range(NUM_PAIRS - 1)), 24'(serial)};
            rej.reason = REJ_BAND;
            rej.info.trace.tag = tok.tag;
            rej.info.trace.lane = tok.lane;
            rej.info.trace.frame_id = tok.frame;
            serial++;
            risk_rejects++;
          end
          T_FRAME_END: begin
            frame_pairs = '0;
            dec_valid = 1'b1;
            dec.kind = DK_FRAME_END;
            dec.trace.frame_id = tok.frame;
            dec.fend.good = tok.good;
            dec.fend.verdict = tok.good ? VRD_GOOD : VRD_FCS;
          end
          default: begin
            dec_valid = 1'b1;
            dec.kind = DK_COMMIT;
            dec.trace.frame_id = tok.frame;
          end
        endcase
      end
    end

    if (spec_mode) begin
      // The port stalls while a good burst's last beat waits, the longest
      // that the builder holds a whole frame's groups. The monitor and the
      // log keep their own pace.
      if (port_stall != 0) begin
        port_stall--;
        ord_ready = 1'b0;
      end else begin
        ord_ready = 1'b1;
        if (u_bld.ord_valid && u_bld.ord_last && !u_bld.ord_abort && ($urandom_range(1) == 0)) begin
          port_stall = $urandom_range(50, 2000);
          ord_ready  = 1'b0;
          spec_stalls++;
        end
      end
      chk_through = now - TS_W'(5);
      enable = 1'b1;
      kill = 1'b0;
    end else begin
      // Order port: random ready with long stalls
      if (port_stall != 0) begin
        port_stall--;
        ord_ready = 1'b0;
      end else begin
        ord_ready = ($urandom_range(99) < ready_pct);
        if ($urandom_range(1999) == 0) port_stall = $urandom_range(100, 3000);
      end

      // Monitor progress: the log waits while it stalls, until the held set
      // grows large
      if (log_stall != 0) log_stall--;
      if (popcount(held) > HELD_LIMIT) log_stall = 0;
      if ((log_stall == 0) && ($urandom_range(2999) == 0)) log_stall = $urandom_range(300, 3000);
      chk_through = (log_stall != 0) ? chk_through : now - TS_W'(5);

      // Log switched off now and then
      if (off_left != 0) off_left--;
      else if ($urandom_range(4999) == 0) off_left = $urandom_range(50, 500);
      enable = (off_left == 0);

      // Kill now and then
      if (kill_left != 0) kill_left--;
      else if ($urandom_range(2999) == 0) kill_left = $urandom_range(10, 200);
      kill = (kill_left != 0);
    end
  end

  // One BBO message every MSG_PERIOD cycles, every lane of the mix deciding
  // and passing risk at risk's own rate, and the frame's end after the last
  // message's groups
  task automatic spec_message();
    int unsigned due;
    if (spec_gap != 0) begin
      spec_gap--;
      return;
    end
    if ((since_reset < 4) || (since_take < MSG_PERIOD) || (spec_left == 0)) return;
    take = 1'b1;
    took = 1'b1;
    since_take = 0;
    due = cycle + RISK_DELAY;
    for (
        int unsigned g = 0;
        g < ((spec_mix == 0) ? 4 : (spec_mix == 1) ? 2 : (spec_mix == 2) ? 3 : 1);
        g++
    ) begin
      token_t tok;
      tok.kind = T_PASS;
      tok.tag = next_tag;
      tok.lane = lane_t'(g);
      tok.frame = frame;
      tok.good = 1'b1;
      tok.basket = (spec_mix == 1) || ((spec_mix == 2) && (g == 2)) ||
          ((spec_mix == 3) && ($urandom_range(1) == 0));
      tok.due = due;
      due += tok.basket ? 3 : 2;
      tokens.push_back(tok);
      spec_groups[spec_mix]++;
    end
    spec_left--;
    if (spec_left == 0) begin
      token_t tok;
      tok.due   = due;
      tok.kind  = T_FRAME_END;
      tok.frame = frame;
      tok.good  = ($urandom_range(7) != 0);
      tokens.push_back(tok);
      frame++;
      spec_frames++;
      spec_left = FRAME_MSGS;
      spec_gap  = FRAME_GAP;
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    now   <= now + 1'b1;
    if (rst_n) begin
      checked_cycles++;
      if (spec_mode && (popcount(held) > spec_max[spec_mix])) spec_max[spec_mix] = popcount(held);
      if (!spec_mode && (popcount(held) > max_held)) max_held = popcount(held);
      if (take) begin
        takes++;
        if (!u_alloc.u_props.any_free) reuses++;
        else if (next_tag != msg_tag_t'(u_alloc.u_props.prev_r + 1'b1)) skips++;
      end
      if (out_valid) outcome_kinds[out.outcome]++;
      if (u_log.lost_out) lost_outcomes++;
      if (u_log.lost_rej) lost_rejects++;
      if (u_log.valid_out) log_reads++;
    end
  end

  // Episodes, each with its own rates, some with a reset in mid-traffic
  initial begin
    rst_n = 1'b0;
    take = 1'b0;
    dec_valid = 1'b0;
    rej_valid = 1'b0;
    cycle = 0;
    now = '0;
    chk_through = '0;
    frame = '0;
    serial = 0;
    kill = 1'b0;
    enable = 1'b1;
    ord_ready = 1'b1;
    port_stall = 0;
    log_stall = 0;
    off_left = 0;
    kill_left = 0;
    header_gap = 8;
    ready_pct = 50;
    reject_pct = 20;
    spec_mode = 1'b0;
    spec_mix = 0;
    spec_left = 0;
    spec_gap = 0;
    spec_frames = 0;
    spec_stalls = 0;
    spec_max = '{default: 0};
    spec_groups = '{default: 0};
    for (int e = 0; e < EPISODES; e++) begin
      rst_n = 1'b0;
      repeat (2 + $urandom_range(3)) @(posedge clk);
      #0.5 rst_n = 1'b1;
      header_gap = $urandom_range(2, 12);
      ready_pct  = $urandom_range(20, 100);
      reject_pct = ($urandom_range(3) == 0) ? 90 : $urandom_range(0, 50);
      if ($urandom_range(3) == 0) begin
        repeat ($urandom_range(EPISODE_CYCLES)) @(posedge clk);
        #0.5 rst_n = 1'b0;
        @(posedge clk);
        #0.5 rst_n = 1'b1;
      end
      repeat (EPISODE_CYCLES) @(posedge clk);
    end

    // Specification traffic, one episode a group mix
    for (int unsigned m = 0; m < 4; m++) begin
      rst_n = 1'b0;
      repeat (3) @(posedge clk);
      spec_mode  = 1'b1;
      spec_mix   = m;
      spec_left  = FRAME_MSGS;
      spec_gap   = 0;
      port_stall = 0;
      #0.5 rst_n = 1'b1;
      while (spec_frames < SPEC_FRAMES * (m + 1)) @(posedge clk);
      repeat (4000) @(posedge clk);
    end
    spec_mode = 1'b0;
    report();
    $finish;
  end

  // Every property must hold, and the traffic must reach the cases the
  // properties are about
  task automatic report();
    int unsigned errors;
    int unsigned failed;
    errors = u_alloc.u_props.errors + u_bld.u_props.errors + u_log.u_props.errors +
        u_join_props.errors;
    $display("tags: %0d headers (%0d three cycles after the last), %0d skipped a held tag,", takes,
             close_takes, skips);
    $display("  %0d found none free, at most %0d held", reuses, max_held);
    $display("decisions: %0d passed, %0d rejected by risk; outcomes sent %0d, frame aborts %0d,",
             passes, risk_rejects, outcome_kinds[OUT_SENT], outcome_kinds[OUT_ABORT_FRAME]);
    $display("  kill aborts %0d, builder rejects %0d", outcome_kinds[OUT_ABORT_KILL],
             outcome_kinds[OUT_REJECT]);
    $display("log: %0d read, %0d outcomes and %0d rejects lost; %0d cycles checked", log_reads,
             lost_outcomes, lost_rejects, checked_cycles);
    failed = (errors != 0);
    failed += (takes == 0) || (close_takes == 0) || (skips == 0) || (reuses != 0);
    failed += (outcome_kinds[OUT_SENT] == 0) || (outcome_kinds[OUT_ABORT_FRAME] == 0) ||
        (outcome_kinds[OUT_ABORT_KILL] == 0) || (outcome_kinds[OUT_REJECT] == 0);
    failed += (log_reads == 0) || (lost_outcomes == 0) || (lost_rejects == 0);
    $display("specification traffic: %0d frames of %0d messages, %0d port stalls at a last beat",
             spec_frames, FRAME_MSGS, spec_stalls);
    for (int unsigned m = 0; m < 4; m++) begin
      $display(
          "  %s: %0d groups, at most %0d tags held (bound %0d, exhausted at %0d)",
          (m == 0) ? "four pairs" : (m == 1) ? "two baskets" : (m == 2) ? "two pairs and a basket" : "one pair or basket",
          spec_groups[m], spec_max[m], HELD_BOUND, HELD_EXHAUSTED);
      if ((spec_max[m] > HELD_BOUND) || (spec_max[m] >= HELD_EXHAUSTED)) begin
        failed++;
        $error("tb_tags_props: %0d tags held, above the bound", spec_max[m]);
      end
      if (spec_max[m] < FRAME_MSGS) begin
        failed++;
        $error("tb_tags_props: the traffic held only %0d tags, not a whole frame's", spec_max[m]);
      end
    end
    $display("%0d passed, %0d failed", 4 - failed, failed);
    if (failed != 0) $error("tb_tags_props: failures");
  endtask

endmodule

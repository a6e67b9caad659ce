// Random traffic into the decision log ring, alone and inside the log unit,
// and the leg count of every record the log unit sends
`timescale 1ns / 1ps
module tb_ring_props;
  import ut_pkg::*;

  localparam int unsigned EPISODES = 40;
  localparam int unsigned EPISODE_CYCLES = 6000;
  localparam int unsigned WALK_CYCLES = 600;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Ring alone, with free records
  logic wr_valid;
  log_rec_t wr_rec;
  logic [LOG_FILL_W-1:0] irq_level;
  logic ring_tready;
  logic ring_tvalid;
  logic [LOG_W-1:0] ring_tdata;
  logic ring_tlast;
  logic [LOG_FILL_W-1:0] ring_fill;
  logic ring_overflow;
  logic ring_irq;

  ut_audit_ring u_ring (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_wr_valid (wr_valid),
      .i_wr_rec   (wr_rec),
      .i_irq_level(irq_level),
      .o_tvalid   (ring_tvalid),
      .i_tready   (ring_tready),
      .o_tdata    (ring_tdata),
      .o_tlast    (ring_tlast),
      .o_fill     (ring_fill),
      .o_overflow (ring_overflow),
      .o_irq_ev   (ring_irq)
  );

  // Log unit, with random outcomes and a monitor that has passed every cycle
  log_cfg_t cfg;
  logic rej_valid;
  risk_rej_t rej;
  logic out_valid;
  bld_out_t out;
  stage_chk_t [NUM_STAGES-1:0] chk;
  logic [TS_W-1:0] now;
  logic [TS_W-1:0] chk_through;
  logic log_tready;
  logic log_tvalid;
  logic [LOG_W-1:0] log_tdata;
  logic log_tlast;
  logic [LOG_FILL_W-1:0] log_fill;
  logic log_record;
  logic log_overflow;
  logic log_irq;

  ut_audit u_audit (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_rej_valid    (rej_valid),
      .i_rej          (rej),
      .i_out_valid    (out_valid),
      .i_out          (out),
      .i_chk          (chk),
      .i_chk_through  (chk_through),
      .i_now          (now),
      .o_log_tvalid   (log_tvalid),
      .i_log_tready   (log_tready),
      .o_log_tdata    (log_tdata),
      .o_log_tlast    (log_tlast),
      .o_fill         (log_fill),
      .o_stat_record  (log_record),
      .o_stat_overflow(log_overflow),
      .o_irq_ev       (log_irq)
  );

  assign chk = '0;
  assign chk_through = now - TS_W'(5);

  always @(posedge clk) begin
    now <= now + 1'b1;
  end

  // Stimulus: each episode picks a write rate and a port stall pattern, so
  // some fill the ring and overflow and some drain it
  int unsigned write_pct;
  int unsigned ready_pct;
  int unsigned stall_left;
  int unsigned since_reset;
  int unsigned outcome_serial;
  logic outcomes_on;

  always @(negedge clk) begin
    wr_valid = ($urandom_range(99) < write_pct);
    for (int i = 0; i < $bits(log_rec_t) / 32; i++) begin
      wr_rec[32*i+:32] = $urandom();
    end
    if (stall_left != 0) begin
      stall_left--;
      ring_tready = 1'b0;
      log_tready  = 1'b0;
    end else begin
      ring_tready = ($urandom_range(99) < ready_pct);
      log_tready  = ($urandom_range(99) < ready_pct);
      if ($urandom_range(3999) == 0) begin
        stall_left = $urandom_range(2000);
      end
    end
    irq_level = LOG_FILL_W'($urandom_range(LOG_DEPTH));
    outcomes_on = rst_n && (since_reset > WALK_CYCLES);
    out_valid = outcomes_on && ($urandom_range(99) < write_pct);
    rej_valid = outcomes_on && ($urandom_range(99) < write_pct / 2);
    out = bld_out_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    rej = risk_rej_t'({$urandom(), $urandom(), $urandom(), $urandom()});

    // Message tags as the book hands them out: one a message, each message
    // with at most four decisions, so a tag comes back only after 512
    // outcomes and the log never holds more than four outcomes of one tag
    out.info.trace.tag = msg_tag_t'(outcome_serial / FANOUT);
    if (out_valid) outcome_serial++;
    rej.info.trace.tag = msg_tag_t'(outcome_serial / FANOUT);
    if (rej_valid) outcome_serial++;
    since_reset = rst_n ? since_reset + 1 : 0;
  end

  // Leg count: every record on the log unit's port must come from an outcome
  // that went in, found by its sequence and order ID, and name 3 legs for a
  // basket's decision and 2 for a pair's
  logic [1:0] legs_want[string];
  logic [LOG_BEATS*LOG_W-1:0] rec_bits;
  int unsigned rec_beat;
  int unsigned legs_seen[4];
  int unsigned legs_errors;

  function automatic string rec_key(seq_t seq, order_id_t order_id);
    return $sformatf("%h/%h", seq, order_id);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_beat = 0;
    end else begin
      if (out_valid)
        legs_want[rec_key(out.info.trace.seq, out.order_id)] = out.info.basket ? 2'd3 : 2'd2;
      if (rej_valid)
        legs_want[rec_key(rej.info.trace.seq, rej.order_id)] = rej.info.basket ? 2'd3 : 2'd2;
      if (log_tvalid && log_tready) begin
        rec_bits[rec_beat*LOG_W+:LOG_W] = log_tdata;
        rec_beat++;
        if (log_tlast) begin
          log_rec_t rec;
          string k;
          rec = log_rec_t'(rec_bits);
          k   = rec_key(rec.seq, rec.order_id);
          legs_seen[rec.legs]++;
          if (rec_beat != LOG_BEATS || !legs_want.exists(
                  k
              ) || rec.legs != legs_want[k] || rec.rsvd2 != '0) begin
            legs_errors++;
            if (legs_errors <= 10)
              $error("tb_ring_props: record %s with %0d legs, %0d beats", k, rec.legs, rec_beat);
          end
          if (legs_want.exists(k)) legs_want.delete(k);
          rec_beat = 0;
        end
      end
    end
  end

  // Episodes, each starting with a reset, some with a reset in mid-traffic
  initial begin
    rst_n = 1'b0;
    now = '0;
    cfg = '{enable: 1'b1, irq_level: LOG_FILL_W'(200)};
    write_pct = 50;
    ready_pct = 50;
    stall_left = 0;
    since_reset = 0;
    outcome_serial = 0;
    rec_beat = 0;
    legs_seen = '{default: 0};
    legs_errors = 0;
    for (int e = 0; e < EPISODES; e++) begin
      rst_n = 1'b0;
      repeat (2 + $urandom_range(3)) @(posedge clk);
      #0.5 rst_n = 1'b1;
      write_pct = $urandom_range(5, 100);
      ready_pct = $urandom_range(0, 100);
      if ($urandom_range(3) == 0) begin
        repeat ($urandom_range(EPISODE_CYCLES)) @(posedge clk);
        #0.5 rst_n = 1'b0;
        @(posedge clk);
        #0.5 rst_n = 1'b1;
      end
      repeat (EPISODE_CYCLES) @(posedge clk);
    end
    report();
    $finish;
  end

  // Every property and lemma must hold on both rings, and the traffic must
  // reach the cases the properties are about
  task automatic report();
    int unsigned errors;
    int unsigned failed;
    errors = u_ring.u_ring_props.errors + u_audit.u_ring.u_ring_props.errors;
    failed = 0;
    $display("log unit:   records with 2 legs %0d, with 3 legs %0d, leg count errors %0d",
             legs_seen[2], legs_seen[3], legs_errors + legs_seen[0] + legs_seen[1]);
    if ((legs_errors != 0) || (legs_seen[2] == 0) || (legs_seen[3] == 0)) failed++;
    $display("ring alone: records %0d, overflows %0d, stalled cycles %0d",
             u_ring.u_ring_props.records, u_ring.u_ring_props.overflows,
             u_ring.u_ring_props.stalls);
    $display("log unit:   records %0d, overflows %0d, stalled cycles %0d",
             u_audit.u_ring.u_ring_props.records, u_audit.u_ring.u_ring_props.overflows,
             u_audit.u_ring.u_ring_props.stalls);
    if (errors != 0) failed++;
    if ((u_ring.u_ring_props.records == 0) || (u_ring.u_ring_props.overflows == 0)) failed++;
    if ((u_audit.u_ring.u_ring_props.records == 0) ||
        (u_audit.u_ring.u_ring_props.overflows == 0)) begin
      failed++;
    end
    $display("%0d passed, %0d failed", 4 - failed, failed);
    if (failed != 0) $error("tb_ring_props: failures");
  endtask

endmodule

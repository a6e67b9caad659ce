// Decision log record builder testbench: stage deltas at their edges against
// the values that gen.py works out, and every other record field
`timescale 1ns / 1ps

module tb_audit_build;
  import ut_pkg::*;
  import ut_audit_pkg::*;

  localparam longint unsigned WATCHDOG_CYCLES = 100_000;
  localparam int unsigned MAX_CASES = 1024;
  localparam int unsigned WORDS_PER_CASE = 24;
  localparam int unsigned RECORD_CYCLES = 4;
  localparam int unsigned PASSES = 2;
  localparam int unsigned SERIAL_RUN = 6;

  typedef struct {
    longint unsigned due;
    aud_out_t entry;
    int index;
    logic [63:0] serial;
  } expect_t;

  logic clk;
  logic rst_n;
  logic valid;
  aud_out_t entry;
  logic rd_valid;
  msg_tag_t rd_tag;
  lane_t rd_lane;
  ts_t [AUD_HIST_STAGES-1:0] hist_ts;
  logic rec_valid;
  log_rec_t rec;

  ut_audit_build dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_valid   (valid),
      .i_entry   (entry),
      .o_rd_valid(rd_valid),
      .o_rd_tag  (rd_tag),
      .o_rd_lane (rd_lane),
      .i_ts      (hist_ts),
      .o_valid   (rec_valid),
      .o_rec     (rec)
  );

  // Cases: count, then per case the risk flag, ingress, stages 1 to 10,
  // outcome cycle and the eleven expected deltas
  logic [63:0] words[1 + MAX_CASES * WORDS_PER_CASE];
  int num_cases;

  longint unsigned cycle;
  int passed;
  int failed;
  int records_checked;
  int drive_index;
  logic [63:0] serial_next;
  logic [63:0] jump_value;
  expect_t expect_q[$];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s (cycle %0d)", what, cycle);
    end
  endfunction

  function automatic logic [63:0] case_word(int index, int offset);
    return words[1+index*WORDS_PER_CASE+offset];
  endfunction

  // History: the driven case's timestamps a cycle after the read, and noise
  // in every other cycle
  always @(posedge clk) begin
    if (rd_valid) begin
      check(rd_tag == entry.meta.info.trace.tag, "history read at the entry's tag");
      check(rd_lane == entry.meta.info.trace.lane, "history read at the entry's lane");
      for (int s = 0; s < AUD_HIST_STAGES; s++) begin
        hist_ts[s] <= case_word(drive_index, 1 + s);
      end
    end else begin
      for (int s = 0; s < AUD_HIST_STAGES; s++) begin
        hist_ts[s] <= {$urandom, $urandom};
      end
    end
  end

  // Records against the expectations, in order and in their cycle
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
    if (rst_n && rec_valid) begin
      if (expect_q.size() == 0) begin
        check(1'b0, "record with no outcome");
      end else begin
        check_record(expect_q.pop_front());
      end
    end
    cycle <= cycle + 1;
  end

  task automatic check_record(expect_t exp);
    logic [LOG_DELTA_W-1:0] got[1:NUM_STAGES-1];
    dec_info_t info;
    string where;

    where = $sformatf("case %0d", exp.index);
    info = exp.entry.meta.info;
    got[STG_LOOKUP] = rec.d_lookup;
    got[STG_FIELD] = rec.d_field;
    got[STG_BOOK] = rec.d_book;
    got[STG_FANOUT] = rec.d_fanout;
    got[STG_ESTIMATE] = rec.d_estimate;
    got[STG_COMPARE] = rec.d_compare;
    got[STG_DECIDE] = rec.d_decide;
    got[STG_RISK] = rec.d_risk;
    got[STG_ORDER] = rec.d_order;
    got[STG_BEAT] = rec.d_beat;
    got[STG_VERDICT] = rec.d_verdict;

    check(cycle == exp.due, $sformatf(
          "%s: record %0d cycles after its entry", where, RECORD_CYCLES + cycle - exp.due));
    for (int s = 1; s < NUM_STAGES; s++) begin
      logic [LOG_DELTA_W-1:0] want;
      want = LOG_DELTA_W'(case_word(exp.index, 12 + s));
      check(got[s] == want, $sformatf(
            "%s: delta of stage %0d is %h, expected %h", where, s, got[s], want));
    end
    check(rec.ts_base == case_word(exp.index, 1), $sformatf("%s: ts_base", where));
    check(rec.serial == exp.serial, $sformatf("%s: serial", where));
    check(rec.seq == info.trace.seq, $sformatf("%s: seq", where));
    check(rec.msg_idx == info.trace.msg_idx, $sformatf("%s: msg_idx", where));
    check(rec.frame_id == info.trace.frame_id, $sformatf("%s: frame_id", where));
    check(rec.tag == info.trace.tag, $sformatf("%s: tag", where));
    check(rec.lane == info.trace.lane, $sformatf("%s: lane", where));
    check(rec.epoch == info.epoch, $sformatf("%s: epoch", where));
    check(rec.action == info.action, $sformatf("%s: action", where));
    check(rec.legs == (info.basket ? 2'd3 : 2'd2), $sformatf("%s: legs", where));
    check(rec.order_id == exp.entry.meta.order_id, $sformatf("%s: order_id", where));
    check(rec.pair == exp.entry.meta.pair, $sformatf("%s: pair", where));
    check(rec.outcome == exp.entry.meta.outcome, $sformatf("%s: outcome", where));
    check(rec.reason == exp.entry.meta.reason, $sformatf("%s: reason", where));
    check(rec.rsvd2 == '0 && rec.rsvd6 == '0, $sformatf("%s: reserved bits", where));
    records_checked++;
  endtask

  // One entry for a case, with random decision fields
  task automatic drive_case(int index);
    aud_out_t next;
    expect_t  exp;

    next = '0;
    next.meta.risk = case_word(index, 0) [0];
    next.meta.order_id = order_id_t'({$urandom, $urandom});
    next.meta.pair = pair_t'($urandom);
    next.meta.outcome = next.meta.risk ? OUT_REJECT : outcome_e'($urandom_range(0, 3));
    next.meta.reason = reject_e'($urandom_range(0, 9));
    next.meta.info.trace = trace_t'({$urandom, $urandom, $urandom, $urandom});
    next.meta.info.epoch = epoch_t'($urandom);
    next.meta.info.action = action_e'($urandom_range(0, 3));
    next.meta.info.basket = 1'($urandom);
    next.ts = case_word(index, 12);

    valid = 1'b1;
    entry = next;
    drive_index = index;
    exp.due = cycle + RECORD_CYCLES;
    exp.entry = next;
    exp.index = index;
    exp.serial = serial_next;
    serial_next++;
    expect_q.push_back(exp);
    @(negedge clk);
    valid = 1'b0;
    entry = aud_out_t'({
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    });
  endtask

  // Sets the serial of the next record, once the pipeline is empty. The
  // builder's own assertion keeps the last serial, so it moves too.
  task automatic jump_serial(logic [63:0] serial);
    repeat (RECORD_CYCLES + 2) @(negedge clk);
    jump_value = serial;
    force dut.serial_r = jump_value;
    force dut.last_serial_r = jump_value - 1'b1;
    @(negedge clk);
    release dut.serial_r;
    release dut.last_serial_r;
    serial_next = serial;
  endtask

  initial begin
    cycle = 0;
    passed = 0;
    failed = 0;
    records_checked = 0;
    serial_next = '0;
    drive_index = 0;
    valid = 1'b0;
    entry = '0;
    hist_ts = '0;

    $readmemh("cases.hex", words);
    num_cases = int'(words[0]);
    if (num_cases == 0 || num_cases > MAX_CASES) begin
      $fatal(1, "cases.hex holds %0d cases", num_cases);
    end

    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Back to back, then with idle cycles between entries
    for (int pass = 0; pass < PASSES; pass++) begin
      for (int i = 0; i < num_cases; i++) begin
        drive_case(i);
        if (pass == 1) begin
          repeat ($urandom_range(0, 3)) @(negedge clk);
        end
      end
    end

    // Serials across the carry into the high half and across the wrap
    jump_serial(64'h0000_0000_FFFF_FFFD);
    for (int i = 0; i < SERIAL_RUN; i++) begin
      drive_case(i);
    end
    jump_serial(64'hFFFF_FFFF_FFFF_FFFD);
    for (int i = 0; i < SERIAL_RUN; i++) begin
      drive_case(i);
    end

    repeat (RECORD_CYCLES + 4) @(negedge clk);
    check(expect_q.size() == 0, "every entry left as a record");
    check(records_checked == PASSES * num_cases + 2 * SERIAL_RUN, "one record per entry");
    $display("records checked %0d of %0d cases, cycles %0d", records_checked, num_cases, cycle);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "audit_build test failed");
    $finish;
  end

endmodule

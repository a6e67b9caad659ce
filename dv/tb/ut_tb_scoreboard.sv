// Scoreboard: runs the reference model beside the design and matches bursts
module ut_tb_scoreboard
  import ut_pkg::*;
  import ut_tb_pkg::*;
#(
    parameter int unsigned MATCH_WAIT = 20000
) (
    input logic i_clk,
    input logic i_rst_n
);

  int unsigned next_frame;
  int unsigned next_report;
  int unsigned next_burst;
  ut_ref_pkg::ut_ref_burst expected[$];
  tb_burst seen[$];
  cycle_t seen_since;
  int unsigned matched;
  int unsigned mismatched;
  int unsigned printed;
  int unsigned decisions;
  bit running;

  initial begin
    running = 0;
    restart();
  end

  function automatic void restart();
    next_frame = 0;
    next_report = 0;
    next_burst = 0;
    expected.delete();
    seen.delete();
    matched = 0;
    mismatched = 0;
    printed = 0;
    decisions = 0;
  endfunction

  // The port sees only what arrives after reset: a frame that straddles the
  // release goes to the model as its tail, and one wholly in reset not at all
  function automatic void to_model(tb_frame f);
    ut_ref_pkg::ut_ref_frame frame = new();
    cycle_t release_cycle = reset_end_cycle + 1;
    int unsigned first = 0;
    if (f.end_cycle < release_cycle && f.end_cycle >= reset_start_cycle) return;
    while (f.word_cycle[first] < release_cycle && f.start_cycle <= reset_end_cycle &&
           f.end_cycle >= reset_start_cycle)
      first++;
    frame.line = f.line;
    frame.mac_err = f.err;
    for (int unsigned i = 4 * first; i < f.nbytes; i++) frame.data.push_back(f.word[i/4][8*(i%4)+:8]);
    for (int unsigned i = first; i < f.word_cycle.size(); i++) frame.word_cycle.push_back(f.word_cycle[i]);
    model.feed_frame(frame);
  endfunction

  // Frames already given that straddle the release come again as tails; the
  // model keeps those given ahead that start after it
  function automatic void after_reset();
    for (int unsigned i = 0; i < next_frame; i++)
      if (frames_scheduled[i].start_cycle <= reset_end_cycle &&
          frames_scheduled[i].end_cycle > reset_end_cycle)
        to_model(frames_scheduled[i]);
  endfunction

  function automatic void drain_model();
    ut_ref_pkg::ut_ref_burst burst;
    ut_ref_pkg::ut_ref_decision decision;
    string text;
    while (model.pop_burst(burst)) expected.push_back(burst);
    while (model.pop_decision(decision)) decisions++;
    while (model.pop_warning(text)) begin
      warnings++;
      $display("[%0d] model: %s", now, text);
    end
  endfunction

  always @(posedge i_clk) begin
    if (running) begin
      while (next_frame < frames_scheduled.size()) begin
        to_model(frames_scheduled[next_frame]);
        next_frame++;
      end
      while (next_report < reports_sent.size()) begin
        model.report(reports_sent[next_report], reports_cycle[next_report]);
        next_report++;
      end
      model.advance(now);
      drain_model();
      while (next_burst < bursts.size()) begin
        if (seen.size() == 0) seen_since = now;
        seen.push_back(bursts[next_burst]);
        next_burst++;
      end
      while (seen.size() != 0 && match_head()) seen_since = now;
      if (seen.size() != 0 && now - seen_since > MATCH_WAIT) begin
        mismatch($sformatf("the model predicts no burst for the design's burst of packet %0d (%s)",
                           seen[0].beat[0].rec.seq, describe(seen[0])));
        void'(seen.pop_front());
        seen_since = now;
      end
    end
  end

  function automatic bit same_frame(tb_burst d, ut_ref_pkg::ut_ref_burst m);
    if (d.flush || m.flush) return d.flush == m.flush;
    return d.beat[0].rec.seq == m.seq;
  endfunction

  // Bursts pair up by packet, in port order: model bursts skipped over to
  // reach the design's next one never came out of the design
  function automatic bit match_head();
    foreach (expected[i]) begin
      if (same_frame(seen[0], expected[i])) begin
        for (int j = 0; j < i; j++)
          mismatch($sformatf("model burst of packet %0d (%0d groups%s) never seen", expected[0].seq,
                             expected[0].group.size(), describe_model(expected[0])));
        for (int j = 0; j < i; j++) void'(expected.pop_front());
        compare(seen.pop_front(), expected.pop_front());
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic string describe_model(ut_ref_pkg::ut_ref_burst m);
    string text = m.flush ? ", flush" : "";
    foreach (m.group[g])
      if (g < 2) text = {text, "; ", rec_str(decode_record(m.group[g].record[0]))};
    return text;
  endfunction

  function automatic string describe(tb_burst b);
    string text = $sformatf("%0d beats, abort %0d", b.beat.size(), b.abort);
    for (int i = 0; i < b.beat.size() && i < 4; i++)
      text = {text, "; ", rec_str(b.beat[i].rec)};
    return text;
  endfunction

  function automatic void mismatch(string what);
    mismatched++;
    if (printed < 20) begin
      printed++;
      fail({"model disagrees: ", what});
    end else begin
      errors++;
    end
  endfunction

  function automatic void compare(tb_burst d, ut_ref_pkg::ut_ref_burst m);
    int unsigned want = 0;
    logic [ORD_W-1:0] records[$];
    bit ok = 1;
    foreach (m.group[g]) begin
      want += m.group[g].legs;
      for (int leg = 0; leg < m.group[g].legs; leg++) records.push_back(m.group[g].record[leg]);
    end
    if (d.flush || m.flush) begin
      if (d.flush != m.flush)
        mismatch($sformatf("flush %0d, model flush %0d (%s)", d.flush, m.flush, describe(d)));
      else matched++;
      return;
    end
    if (d.abort != m.abort) begin
      mismatch($sformatf("burst of packet %0d: abort %0d, model %0d (%s)", m.seq, d.abort,
                         m.abort, describe(d)));
      ok = 0;
    end
    // A burst cut by kill ends with a zero abort beat after the record beats
    // that the model loaded before the cut
    if (m.killed && d.beat.size() != 0 && d.beat[d.beat.size()-1].data == '0) begin
      tb_burst cut = new();
      cut.abort = d.abort;
      cut.beat = d.beat[0:d.beat.size()-2];
      d = cut;
    end
    if (m.killed) want = m.beats;
    if (d.beat.size() != want) begin
      mismatch($sformatf("burst of packet %0d: %0d beats, model %0d groups of %0d beats (%s), model%s",
                         m.seq, d.beat.size(), m.group.size(), want, describe(d), describe_model(m)));
      ok = 0;
    end
    for (int i = 0; i < d.beat.size() && i < want; i++) begin
      logic [ORD_W-1:0] rec = records[i];
      if (d.beat[i].data != rec) begin
        mismatch($sformatf("burst of packet %0d beat %0d: %s, model %s", m.seq, i,
                           rec_str(d.beat[i].rec), rec_str(decode_record(rec))));
        ok = 0;
        break;
      end
    end
    if (ok) matched++;
  endfunction

  // Whatever either side still holds at the end is a disagreement
  function automatic void final_check();
    model.advance(now);
    drain_model();
    while (seen.size() != 0 && match_head());
    foreach (seen[i]) mismatch($sformatf("design burst with no model burst: %s", describe(seen[i])));
    foreach (expected[i])
      mismatch($sformatf("model burst of packet %0d with %0d groups never seen%s", expected[i].seq,
                         expected[i].group.size(), describe_model(expected[i])));
    seen.delete();
    expected.delete();
  endfunction

endmodule

// Feed arbiter unit testbench, driven with parser records
`timescale 1ns / 1ps
module tb_arbiter;
  import ut_pkg::*;
  import arbiter_model_pkg::*;

  localparam longint WATCHDOG_CYCLES = 400_000;
  localparam longint COMMIT_WAIT_MAX = 1_200;
  localparam int unsigned LOSS_MARGIN = 3;

  // 10 Gb/s over 32-bit words at 360 MHz: a word costs 3600 credits and
  // every cycle earns 3125
  localparam int unsigned LINE_CREDIT = 3125;
  // A 64-byte frame with preamble and gap is 84 bytes, 24.2 cycles at 10GbE
  localparam int unsigned MIN_FRAME_CYCLES = 24;
  // Longest window for these frames, from the arbiter's specification
  localparam int unsigned LONGEST_WINDOW = 3064;
  localparam int unsigned WORD_COST = 3600;
  // Cycle counter of the second arbiter, short so that it wraps within a test
  localparam int unsigned SHORT_TIME_W = 9;

  // Clock, reset and DUT
  logic clk;
  logic rst_n;

  logic [1:0] hdr_valid;
  pkt_hdr_t [1:0] hdr;
  logic [1:0] field_valid;
  line_field_t [1:0] field;
  logic [1:0] vrd_valid;
  line_verdict_t [1:0] vrd;
  logic [23:0] gap_window;
  logic commit_req;
  epoch_t commit_epoch;
  logic commit_ack;
  logic tok_valid;
  msg_tok_t tok;
  logic lost_valid;
  seq_t lost_count;
  logic [7:0] stat;

  ut_feed_arbiter u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_hdr_valid   (hdr_valid),
      .i_hdr         (hdr),
      .i_field_valid (field_valid),
      .i_field       (field),
      .i_vrd_valid   (vrd_valid),
      .i_vrd         (vrd),
      .i_gap_window  (gap_window),
      .i_commit_req  (commit_req),
      .i_commit_epoch(commit_epoch),
      .o_commit_ack  (commit_ack),
      .o_tok_valid   (tok_valid),
      .o_tok         (tok),
      .o_lost_valid  (lost_valid),
      .o_lost_count  (lost_count),
      .o_stat        (stat)
  );

  // The same arbiter with a short cycle counter, on the same inputs. Only the
  // exact expiry test reads its outputs.
  logic short_commit_ack;
  logic short_tok_valid;
  msg_tok_t short_tok;
  logic short_lost_valid;
  seq_t short_lost_count;
  logic [7:0] short_stat;

  ut_feed_arbiter #(
      .TIME_W(SHORT_TIME_W)
  ) u_short (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_hdr_valid   (hdr_valid),
      .i_hdr         (hdr),
      .i_field_valid (field_valid),
      .i_field       (field),
      .i_vrd_valid   (vrd_valid),
      .i_vrd         (vrd),
      .i_gap_window  (gap_window),
      .i_commit_req  (commit_req),
      .i_commit_epoch(commit_epoch),
      .o_commit_ack  (short_commit_ack),
      .o_tok_valid   (short_tok_valid),
      .o_tok         (short_tok),
      .o_lost_valid  (short_lost_valid),
      .o_lost_count  (short_lost_count),
      .o_stat        (short_stat)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Stimulus schedule, one event per line and cycle
  typedef enum {
    EV_HDR,
    EV_FIELD,
    EV_VRD
  } ev_kind_e;

  typedef struct {
    ev_kind_e kind;
    pkt_hdr_t hdr;
    line_field_t fld;
    line_verdict_t vrd;
  } ev_t;

  ev_t sched[2][longint];
  // Packets a test expects both lines to refuse, and so to be lost
  bit refused_ok[longint unsigned];
  longint cycle;
  longint line_free[2];
  line_frame_id_t line_fid[2];
  int unsigned gap_pct;
  int unsigned ifg_min;
  bit line_rate;
  int unsigned credit[2];
  packet_book book;
  ledger led;

  // Test bookkeeping
  int unsigned tests_passed;
  int unsigned tests_failed;
  int unsigned errors;
  string test_name;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 10) $display("[%0d] %s: %s", cycle, test_name, msg);
  endfunction

  // Schedule one frame; the line starts it no earlier than its previous frame allows
  function automatic longint add_frame(int line, longint earliest, seq_t real_seq, seq_t hdr_seq,
                                       verdict_e verdict, int count = -1);
    longint t;
    line_field_t words[$];
    ev_t e;
    t = (earliest > line_free[line]) ? earliest : line_free[line];
    e = '{default: '0, kind: EV_HDR};
    e.hdr.frame_id = line_fid[line];
    e.hdr.seq = hdr_seq;
    e.hdr.count = msg_idx_t'((count >= 0) ? count : book.msg_count(real_seq));
    sched[line][t] = e;
    led.add(line, hdr_seq, real_seq, verdict, t);
    t += 2;
    book.words(real_seq, words);
    foreach (words[i]) begin
      if (line_rate) begin
        credit[line] += LINE_CREDIT;
        while (credit[line] < WORD_COST) begin
          credit[line] += LINE_CREDIT;
          t++;
        end
        credit[line] -= WORD_COST;
      end else if ($urandom_range(99) < gap_pct) begin
        t += $urandom_range(3, 1);
      end
      e = '{default: '0, kind: EV_FIELD};
      e.fld = words[i];
      e.fld.frame_id = line_fid[line];
      sched[line][t] = e;
      t++;
    end
    e = '{default: '0, kind: EV_VRD};
    e.vrd.frame_id = line_fid[line];
    e.vrd.verdict = verdict;
    sched[line][t] = e;
    line_fid[line]++;
    line_free[line] = t + ifg_min + $urandom_range(2);
    return t;
  endfunction

  // Cycles a line needs for one packet at line rate, for spacing the schedule
  function automatic longint frame_cycles(seq_t seq);
    line_field_t words[$];
    book.words(seq, words);
    return 24 + words.size() + (words.size() * gap_pct) / 50;
  endfunction

  // Gap window changes at planned cycles
  logic [23:0] window_plan[longint];

  // Drive the scheduled events and window changes between clock edges
  always @(negedge clk) begin
    if (window_plan.exists(cycle)) gap_window <= window_plan[cycle];
    hdr_valid <= '0;
    field_valid <= '0;
    vrd_valid <= '0;
    hdr <= '0;
    field <= '0;
    vrd <= '0;
    if (rst_n) begin
      for (int l = 0; l < 2; l++) begin
        if (sched[l].exists(cycle)) begin
          case (sched[l][cycle].kind)
            EV_HDR: begin
              hdr_valid[l] <= 1'b1;
              hdr[l] <= sched[l][cycle].hdr;
            end
            EV_FIELD: begin
              field_valid[l] <= 1'b1;
              field[l] <= sched[l][cycle].fld;
            end
            default: begin
              vrd_valid[l] <= 1'b1;
              vrd[l] <= sched[l][cycle].vrd;
            end
          endcase
        end
      end
    end
  end

  // Commit requests, random or at planned cycles. A request raised here is
  // seen by the arbiter together with the line events of the same cycle.
  bit commit_en;
  longint commit_plan[$];
  bit commit_acked;
  longint commit_start;
  int unsigned commits_req;
  int unsigned commits_seen;
  longint commit_wait_max;

  function automatic bit planned_commit_due();
    if (commit_plan.size() == 0 || cycle < commit_plan[0]) return 0;
    void'(commit_plan.pop_front());
    return 1;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      commit_req <= 1'b0;
    end else if (commit_req && commit_acked) begin
      commit_req <= 1'b0;
    end else if (!commit_req && (planned_commit_due() || (commit_en && ($urandom_range(
            150
        ) == 0)))) begin
      commit_req   <= 1'b1;
      commit_epoch <= epoch_t'($urandom);
      commit_acked <= 1'b0;
      commit_start <= cycle + 1;
      commits_req++;
    end
  end

  // Output monitor and checker
  bit in_pkt;
  bit msg_open;
  seq_t pkt_seq;
  msg_idx_t pkt_count;
  frame_id_t pkt_fid;
  line_field_t pkt_words[$];
  frame_id_t next_fid;
  bit have_good;
  seq_t last_good;
  seq_t first_good;
  longint loss_acc;
  longint last_loss_cycle;
  bit good_set[longint unsigned];
  longint lost_at[longint unsigned];
  int unsigned n_start;
  int unsigned n_withdrawn;
  int unsigned n_loss_tokens;
  longint loss_total;
  int unsigned stat_count[8];
  int live_check_line;

  // Commit placement checks of the directed commit tests
  bit commit_first_check;
  bit replay_gap_check;
  bit pkt_replayed;
  int unsigned pkt_idle;
  int unsigned replays_checked;

  // Output cycles of every packet, for the directed timing checks
  typedef struct {
    seq_t seq;
    bit replayed;
    longint start_at;
    longint first_word_at;
    longint end_at;
    int unsigned words;
    int unsigned idle;
    verdict_e verdict;
  } pkt_rec_t;

  pkt_rec_t pkt_log[$];
  longint pkt_start_at;
  longint pkt_first_word_at;

  // Cycles of gap openings and expiries of both arbiters. A statistics bit
  // pulses in the cycle after its event, as a token decided with it would.
  longint gap_open_at[2][$];
  longint expired_at[2][$];
  longint run_from;

  // The skid as the rules describe it: a commit that takes the slot of a due
  // live event puts that event into the skid, the skid leaves first, and a
  // cycle without an event of the line empties it
  bit skid_full;
  ev_t skid_ev;
  int unsigned skid_loads;
  int unsigned skid_cycles;
  int unsigned skid_run;
  int unsigned skid_run_max;

  function automatic void monitor_clear();
    in_pkt   = 0;
    msg_open = 0;
    pkt_words.delete();
    next_fid  = '0;
    have_good = 0;
    loss_acc  = 0;
    good_set.delete();
    lost_at.delete();
    n_start = 0;
    n_withdrawn = 0;
    n_loss_tokens = 0;
    loss_total = 0;
    foreach (stat_count[i]) stat_count[i] = 0;
    pkt_replayed = 0;
    pkt_idle = 0;
    pkt_log.delete();
    foreach (gap_open_at[i]) gap_open_at[i].delete();
    foreach (expired_at[i]) expired_at[i].delete();
    replays_checked = 0;
    skid_full = 0;
    skid_loads = 0;
    skid_cycles = 0;
    skid_run = 0;
    skid_run_max = 0;
  endfunction

  function automatic bit tok_carries(ev_t e);
    if (!tok_valid) return 0;
    case (e.kind)
      EV_HDR: return tok.kind == TOK_FRAME_START && tok.data == e.hdr.seq;
      EV_FIELD:
      return tok.kind == TOK_FIELD && tok.data[31:0] == e.fld.data && tok.msg_idx == e.fld.msg_idx &&
          tok.field == e.fld.field && tok.last == e.fld.last;
      default: return tok.kind == TOK_FRAME_END && tok.data[3:0] == e.vrd.verdict;
    endcase
  endfunction

  function automatic string ev_name(ev_t e);
    case (e.kind)
      EV_HDR:   return "live header";
      EV_FIELD: return "live field";
      default:  return "live verdict";
    endcase
  endfunction

  // Live forwarding: every event of the checked line leaves one cycle later,
  // or two while the skid holds an earlier one
  function automatic void check_live(int line);
    bit  due;
    ev_t e;
    due = sched[line].exists(cycle - 1);
    if (due) e = sched[line][cycle-1];
    if (skid_full) begin
      if (!tok_carries(skid_ev))
        fail($sformatf("%s did not leave the skid in order", ev_name(skid_ev)));
      skid_full = due;
      skid_ev   = e;
    end else if (tok_valid && tok.kind == TOK_COMMIT) begin
      if (due) begin
        skid_full = 1;
        skid_ev   = e;
        skid_loads++;
      end
    end else if (due && !tok_carries(e)) begin
      fail($sformatf("%s did not leave one cycle later", ev_name(e)));
    end
    if (skid_full) begin
      skid_cycles++;
      skid_run++;
      if (skid_run > skid_run_max) skid_run_max = skid_run;
    end else begin
      skid_run = 0;
    end
  endfunction

  function automatic void check_good_packet();
    line_field_t want[$];
    book.words(pkt_seq, want);
    if (!led.delivered_good(pkt_seq) && !led.has_bad_copy(pkt_seq, VRD_GOOD))
      fail($sformatf("packet %0d ended good but no line delivered it good", pkt_seq));
    if (pkt_count != msg_idx_t'(book.msg_count(pkt_seq)))
      fail($sformatf("packet %0d start carries count %0d", pkt_seq, pkt_count));
    if (want.size() != pkt_words.size()) begin
      fail($sformatf(
           "packet %0d forwarded %0d words, expected %0d", pkt_seq, pkt_words.size(), want.size()));
    end else begin
      foreach (want[i]) begin
        if (pkt_words[i] != want[i]) begin
          fail($sformatf("packet %0d word %0d differs", pkt_seq, i));
          break;
        end
      end
    end
    if (have_good) begin
      if (pkt_seq != last_good + 1 + seq_t'(loss_acc))
        fail($sformatf("packet %0d after %0d with %0d declared lost", pkt_seq, last_good, loss_acc
             ));
      for (seq_t s = last_good + 1; s < pkt_seq; s++) lost_at[s] = last_loss_cycle;
    end else begin
      if (loss_acc != 0) fail("loss declared before the first packet after reset");
      first_good = pkt_seq;
    end
    if (good_set.exists(pkt_seq)) fail($sformatf("packet %0d forwarded good twice", pkt_seq));
    good_set[pkt_seq] = 1;
    have_good = 1;
    last_good = pkt_seq;
    loss_acc = 0;
  endfunction

  // A withdrawn packet must be a prefix of some bad frame with its header
  function automatic void check_withdrawn_packet(verdict_e v);
    line_field_t want[$];
    bit found;
    bit matched;
    found   = 0;
    matched = 0;
    foreach (led.copies[c]) begin
      if (led.copies[c].hdr_seq != pkt_seq || led.copies[c].verdict != v) continue;
      found = 1;
      book.words(led.copies[c].real_seq, want);
      if (pkt_words.size() > want.size()) continue;
      matched = 1;
      foreach (pkt_words[i]) begin
        if (pkt_words[i] != want[i]) begin
          matched = 0;
          break;
        end
      end
      if (matched) break;
    end
    if (!found)
      fail($sformatf("packet %0d withdrawn with verdict %0d that no frame had", pkt_seq, v));
    else if (!matched) fail($sformatf("withdrawn packet %0d matches none of its frames", pkt_seq));
    n_withdrawn++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      monitor_clear();
      run_from = cycle + 1;
    end else begin
      for (int i = 0; i < 8; i++) if (stat[i]) stat_count[i]++;
      if (stat[5]) gap_open_at[0].push_back(cycle - 1);
      if (stat[7]) expired_at[0].push_back(cycle - 1);
      if (short_stat[5]) gap_open_at[1].push_back(cycle - 1);
      if (short_stat[7]) expired_at[1].push_back(cycle - 1);

      if (lost_valid && !(tok_valid && tok.kind == TOK_LOSS))
        fail("lost pulse without a loss token");
      if (commit_ack && !(tok_valid && tok.kind == TOK_COMMIT)) fail("commit ack without a token");

      if (live_check_line >= 0) check_live(live_check_line);

      // A waiting commit takes the first slot at a message boundary
      if (commit_first_check && commit_req && !commit_acked && cycle >= commit_start && !msg_open &&
          !(tok_valid && tok.kind == TOK_COMMIT))
        fail($sformatf("commit requested at %0d missed the boundary at %0d", commit_start, cycle));

      // A replay whose words are all buffered leaves without an idle cycle
      if (in_pkt && !tok_valid) pkt_idle++;

      if (tok_valid) begin
        case (tok.kind)
          TOK_FRAME_START: begin
            if (in_pkt) fail("frame start inside a packet");
            if (tok.frame_id != next_fid)
              fail($sformatf("frame ID %0d, expected %0d", tok.frame_id, next_fid));
            in_pkt = 1;
            msg_open = 0;
            pkt_seq = tok.data;
            pkt_count = tok.msg_idx;
            pkt_fid = tok.frame_id;
            pkt_words.delete();
            pkt_replayed = stat[4];
            pkt_idle = 0;
            pkt_start_at = cycle;
            pkt_first_word_at = -1;
            next_fid++;
            n_start++;
          end
          TOK_FIELD: begin
            line_field_t w;
            if (!in_pkt) fail("field outside a packet");
            if (tok.frame_id != pkt_fid) fail("field with another frame ID");
            if (tok.data[63:32] != '0) fail("field with upper data bits set");
            w = '0;
            w.msg_idx = tok.msg_idx;
            w.mtype = tok.mtype;
            w.field = tok.field;
            w.last = tok.last;
            w.data = tok.data[31:0];
            if (pkt_words.size() == 0) pkt_first_word_at = cycle;
            pkt_words.push_back(w);
            msg_open = !tok.last;
          end
          TOK_FRAME_END: begin
            if (!in_pkt) fail("frame end outside a packet");
            if (tok.frame_id != pkt_fid) fail("frame end with another frame ID");
            if (verdict_e'(tok.data[3:0]) == VRD_GOOD) check_good_packet();
            else check_withdrawn_packet(verdict_e'(tok.data[3:0]));
            if (replay_gap_check && pkt_replayed && verdict_e'(tok.data[3:0]) == VRD_GOOD) begin
              if (pkt_idle != 0)
                fail($sformatf("replay of packet %0d had %0d idle cycles", pkt_seq, pkt_idle));
              replays_checked++;
            end
            pkt_log.push_back('{pkt_seq, pkt_replayed, pkt_start_at, pkt_first_word_at, cycle,
                              pkt_words.size(), pkt_idle, verdict_e'(tok.data[3:0])});
            in_pkt   = 0;
            msg_open = 0;
          end
          TOK_LOSS: begin
            if (in_pkt) fail("loss inside a packet");
            if (tok.data == '0) fail("loss of zero packets");
            if (!(lost_valid && lost_count == tok.data)) fail("loss token without its lost pulse");
            loss_acc += longint'(tok.data);
            loss_total += longint'(tok.data);
            last_loss_cycle = cycle;
            n_loss_tokens++;
          end
          TOK_COMMIT: begin
            if (msg_open) fail("commit between the words of a message");
            if (!commit_req || commit_acked) fail("commit token without a request");
            if (tok.data != 64'(commit_epoch)) fail("commit with the wrong epoch");
            if (!commit_ack) fail("commit token without its ack");
            if (cycle - commit_start > commit_wait_max) commit_wait_max = cycle - commit_start;
            commit_acked <= 1'b1;
            commits_seen++;
          end
          default: fail("unknown token kind");
        endcase
      end

      if (commit_req && !commit_acked && (cycle - commit_start > COMMIT_WAIT_MAX))
        fail("commit waited too long");
      if (cycle > WATCHDOG_CYCLES)
        $fatal(1, "watchdog: %s still running at cycle %0d", test_name, cycle);
    end
    cycle <= cycle + 1;
  end

  // Test frame
  function automatic void clear_stimulus();
    sched[0].delete();
    sched[1].delete();
    led.clear();
    line_free[0] = cycle + 2;
    line_free[1] = cycle + 2;
  endfunction

  task automatic start_test(string name, int unsigned seed, int unsigned window);
    test_name = name;
    errors = 0;
    void'($urandom(seed));
    book = new();
    gap_pct = 10;
    ifg_min = 4;
    line_rate = 0;
    credit = '{0, 0};
    live_check_line = -1;
    commit_en = 0;
    commit_plan.delete();
    commit_first_check = 0;
    replay_gap_check = 0;
    gap_window = 24'(window);
    window_plan.delete();
    refused_ok.delete();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    clear_stimulus();
    line_fid[0] = line_frame_id_t'($urandom);
    line_fid[1] = line_frame_id_t'($urandom);
    commits_req = 0;
    commits_seen = 0;
    commit_wait_max = 0;
    rst_n <= 1'b1;
  endtask

  function automatic longint last_event();
    longint t;
    t = cycle;
    for (int l = 0; l < 2; l++) begin
      longint k;
      if (sched[l].last(k) && k > t) t = k;
    end
    return t;
  endfunction

  task automatic run_out(longint drain);
    longint stop;
    stop = last_event() + drain;
    while (cycle < stop) @(posedge clk);
    commit_en = 0;
    repeat (COMMIT_WAIT_MAX + 10) begin
      @(posedge clk);
      if (!commit_req) break;
    end
  endtask

  // Outcome checks. Strict: every sequence delivered good by a line in order is
  // forwarded and every other one up to the highest is declared lost.
  task automatic end_test(bit strict);
    seq_t hi;
    if (in_pkt) fail("packet still open at the end");
    if (commit_req) fail("commit request never acknowledged");
    if (commits_seen != commits_req) fail("commit count differs from requests");
    if (stat_count[0] != n_start) fail("forwarded count differs from frame starts");
    if (stat_count[3] != n_withdrawn) fail("withdrawn count differs from withdrawn packets");
    if (stat_count[4] > n_start) fail("more replays than packets");
    if (n_loss_tokens > stat_count[7]) fail("more losses than window expiries");
    if (stat_count[5] != stat_count[6] + stat_count[7])
      fail("gaps opened differ from gaps filled and expired");
    hi = led.highest_good();
    if (!have_good) begin
      if (led.copies.size() != 0) fail("nothing forwarded");
    end else begin
      if (last_good != hi)
        fail($sformatf("last packet forwarded %0d, highest delivered %0d", last_good, hi));
      for (seq_t s = first_good; s <= last_good; s++) begin
        if (good_set.exists(s) || refused_ok.exists(s)) continue;
        if (!lost_at.exists(s)) fail($sformatf("packet %0d neither forwarded nor lost", s));
        else if (strict && led.delivered_good(s))
          fail($sformatf("packet %0d delivered good but declared lost", s));
        else if (!strict && led.first_good(s) >= 0 && led.first_good(s) + LOSS_MARGIN < lost_at[s])
          fail($sformatf(
               "packet %0d arrived good at %0d, declared lost at %0d",
               s,
               led.first_good(
                   s
               ),
               lost_at[s]
               ));
      end
    end
    if (errors == 0) tests_passed++;
    else tests_failed++;
    $display("%-28s %s  packets %0d withdrawn %0d lost %0d commits %0d wait %0d", test_name,
             (errors == 0) ? "pass" : "FAIL", n_start, n_withdrawn, loss_total, commits_seen,
             commit_wait_max);
  endtask

  function automatic void expect_count(string what, longint got, longint want);
    if (got != want) fail($sformatf("%s %0d, expected %0d", what, got, want));
  endfunction

  // Traffic helpers
  // Both lines carry the same packets, line B behind line A by skew cycles
  function automatic longint both_lines(seq_t first, int n, longint start, longint skew_b,
                                        ref verdict_e bad[2][longint unsigned],
                                        ref bit lose[2][longint unsigned]);
    longint t;
    t = start;
    for (int i = 0; i < n; i++) begin
      seq_t s;
      s = first + seq_t'(i);
      if (!lose[0].exists(s)) void'(add_frame(0, t, s, s, bad[0].exists(s) ? bad[0][s] : VRD_GOOD));
      if (!lose[1].exists(s))
        void'(add_frame(1, t + skew_b, s, s, bad[1].exists(s) ? bad[1][s] : VRD_GOOD));
      t += frame_cycles(s) + $urandom_range(8);
    end
    return t;
  endfunction

  // Bring the arbiter out of resynchronisation with a few clean packets
  function automatic longint warm_up(seq_t first, int n, longint skew_b);
    verdict_e none[2][longint unsigned];
    bit lose[2][longint unsigned];
    return both_lines(first, n, cycle + 4, skew_b, none, lose);
  endfunction

  // Directed tests
  // After reset the first packet is replayed from the buffer, so the live
  // check starts once the warm-up packets have left
  task automatic t_live_latency();
    longint t;
    start_test("live_latency", 11, 1000);
    t = cycle + 4;
    for (int s = 100; s < 103; s++) t = add_frame(0, t, seq_t'(s), seq_t'(s), VRD_GOOD);
    while (cycle < t + 100) @(posedge clk);
    live_check_line = 0;
    t = cycle + 2;
    for (int s = 103; s < 140; s++) t = add_frame(0, t, seq_t'(s), seq_t'(s), VRD_GOOD);
    run_out(50);
    live_check_line = -1;
    end_test(1);
  endtask

  task automatic t_tie_bad_fcs_a();
    verdict_e bad[2][longint unsigned];
    bit lose[2][longint unsigned];
    longint t;
    start_test("tie_bad_fcs_a", 12, 2000);
    t = warm_up(0, 4, 0);
    bad[0][6] = VRD_FCS;
    bad[0][9] = VRD_MAC_ERR;
    t = both_lines(4, 12, t, 0, bad, lose);
    run_out(300);
    expect_count("withdrawn", n_withdrawn, 2);
    expect_count("lost", loss_total, 0);
    if (stat_count[4] < 2) fail("line B's copies were not replayed");
    if (stat_count[1] < 10) fail("line B's captured copies were not counted as duplicates");
    end_test(1);
  endtask

  task automatic t_skew_loss(string name, int unsigned seed, longint skew_b, seq_t lose_a,
                             seq_t lose_b);
    verdict_e bad[2][longint unsigned];
    bit lose[2][longint unsigned];
    longint t;
    start_test(name, seed, 3000);
    t = warm_up(0, 4, skew_b);
    lose[0][lose_a] = 1;
    lose[1][lose_b] = 1;
    t = both_lines(4, 30, t, skew_b, bad, lose);
    run_out(400);
    expect_count("lost", loss_total, 0);
    if (stat_count[6] < 1) fail("the loss on the leading line did not open and fill a gap");
    end_test(1);
  endtask

  task automatic t_loss_both();
    verdict_e bad[2][longint unsigned];
    bit lose[2][longint unsigned];
    longint t;
    start_test("loss_both_lines", 14, 200);
    t = warm_up(0, 4, 15);
    lose[0][10] = 1;
    lose[1][10] = 1;
    lose[0][20] = 1;
    lose[1][20] = 1;
    lose[0][21] = 1;
    lose[1][21] = 1;
    t = both_lines(4, 30, t, 15, bad, lose);
    run_out(600);
    expect_count("lost", loss_total, 3);
    expect_count("loss tokens", n_loss_tokens, 2);
    end_test(1);
  endtask

  task automatic t_window_expiry_traffic();
    verdict_e bad[2][longint unsigned];
    bit lose[2][longint unsigned];
    longint t;
    start_test("window_expiry_traffic", 15, 40);
    gap_pct = 0;
    book.default_msgs = 1;
    t = warm_up(0, 4, 3);
    for (int s = 8; s < 60; s += 7) begin
      lose[0][s] = 1;
      lose[1][s] = 1;
    end
    lose[0][31] = 1;
    lose[1][32] = 1;
    t = both_lines(4, 60, t, 3, bad, lose);
    run_out(300);
    expect_count("lost", loss_total, 8);
    end_test(1);
  endtask

  task automatic t_window_zero();
    verdict_e bad[2][longint unsigned];
    bit lose[2][longint unsigned];
    longint t;
    start_test("window_zero", 16, 0);
    t = warm_up(0, 4, 0);
    lose[0][12] = 1;
    lose[1][12] = 1;
    t = both_lines(4, 20, t, 0, bad, lose);
    run_out(300);
    expect_count("lost", loss_total, 1);
    end_test(0);
  endtask

  task automatic t_reset_mid_traffic();
    verdict_e bad[2][longint unsigned];
    bit lose[2][longint unsigned];
    longint t;
    longint reset_at;
    start_test("reset_mid_traffic", 17, 2000);
    t = warm_up(0, 10, 5);
    reset_at = cycle + 150;
    while (cycle < reset_at) @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    clear_stimulus();
    line_free[0] = cycle + 1;
    line_free[1] = cycle + 1;
    // header in the first cycle after reset
    t = both_lines(40, 20, cycle + 1, 5, bad, lose);
    rst_n <= 1'b1;
    run_out(400);
    expect_count("lost", loss_total, 0);
    if (!have_good || first_good != 40) fail("first packet after reset is not the first delivered");
    end_test(1);
  endtask

  // A delivers 6 ahead of 5 and repeats 5; B delivers in order
  task automatic t_murphi_reorder();
    longint t;
    start_test("murphi_reorder_one_buffer", 18, 2000);
    t = warm_up(0, 5, 0);
    void'(add_frame(0, t, 6, 6, VRD_GOOD));
    t = add_frame(1, t + 10, 5, 5, VRD_GOOD);
    t = add_frame(1, t, 6, 6, VRD_GOOD);
    t = add_frame(1, t, 7, 7, VRD_GOOD);
    void'(add_frame(0, t, 5, 5, VRD_GOOD));
    void'(add_frame(0, t, 7, 7, VRD_GOOD));
    void'(warm_up(8, 6, 0));
    run_out(300);
    expect_count("lost", loss_total, 0);
    end_test(1);
  endtask

  // B's long copy of 5 fails while A delivers 5 to 8; B then delivers 6 to 8
  task automatic t_murphi_long_bad();
    longint t;
    longint tb;
    start_test("murphi_long_bad_two_buffers", 19, 3000);
    t = warm_up(0, 5, 0);
    book.msgs_of[5] = 40;
    tb = add_frame(1, t, 5, 5, VRD_FCS);
    t = add_frame(0, t + 3, 5, 5, VRD_GOOD);
    for (int s = 6; s < 9; s++) t = add_frame(0, t, seq_t'(s), seq_t'(s), VRD_GOOD);
    for (int s = 6; s < 9; s++) tb = add_frame(1, tb, seq_t'(s), seq_t'(s), VRD_GOOD);
    void'(warm_up(9, 6, 0));
    run_out(400);
    expect_count("lost", loss_total, 0);
    end_test(1);
  endtask

  // One bad FCS on a long frame while both lines keep delivering small ones
  task automatic t_long_replay_small_packets();
    longint ta;
    longint tb;
    start_test("long_replay_small_packets", 20, 2000);
    gap_pct = 0;
    book.all_bbo = 1;
    book.default_msgs = 1;
    book.msgs_of[10] = 45;
    ta = warm_up(0, 10, 6);
    if (line_free[0] > ta) ta = line_free[0];
    if (line_free[1] > ta + 6) ta = line_free[1] - 6;
    tb = add_frame(1, ta + 6, 10, 10, VRD_GOOD) + 8;
    ta = add_frame(0, ta, 10, 10, VRD_FCS) + 8;
    for (int s = 11; s < 40; s++) begin
      void'(add_frame(0, ta, seq_t'(s), seq_t'(s), VRD_GOOD));
      void'(add_frame(1, tb, seq_t'(s), seq_t'(s), VRD_GOOD));
      ta += 33;
      tb += 33;
    end
    run_out(600);
    expect_count("withdrawn", n_withdrawn, 1);
    expect_count("lost", loss_total, 0);
    end_test(1);
  endtask

  // Commit behind a long live packet whose words arrive back to back
  task automatic t_commit_long_live(string name, int unsigned words_gap_pct);
    longint t;
    start_test(name, 21, 2000);
    gap_pct = words_gap_pct;
    book.all_bbo = 1;
    book.default_msgs = 45;
    commit_en = 1;
    t = cycle + 4;
    for (int s = 0; s < 12; s++) t = add_frame(0, t, seq_t'(s), seq_t'(s), VRD_GOOD) + 8;
    run_out(600);
    if (commits_req == 0) fail("no commit requested");
    end_test(1);
  endtask

  // Commits during live 45-BBO packets on line A. The first packets after
  // reset are replayed, so the checks start once the warm-up has left. Back
  // to back, each packet gets one request: on eight consecutive words of its
  // third and fourth messages, on its header, in the idle cycle after the
  // header, in the gap before the packet and in its last message. At line
  // rate the requests come every 45 to 52 cycles.
  task automatic t_commit_live(string name, int unsigned seed, bit at_line_rate);
    longint t;
    longint hdr_at;
    longint v;
    int unsigned loads_want;
    start_test(name, seed, 2000);
    gap_pct = 0;
    book.all_bbo = 1;
    book.default_msgs = 1;
    t = cycle + 4;
    for (int s = 0; s < 3; s++) t = add_frame(0, t, seq_t'(s), seq_t'(s), VRD_GOOD);
    while (cycle < t + 100) @(posedge clk);
    live_check_line = 0;
    commit_first_check = 1;
    line_rate = at_line_rate;
    book.default_msgs = 45;
    loads_want = 0;
    t = cycle + 10;
    for (int i = 0; i < 12; i++) begin
      hdr_at = (t > line_free[0]) ? t : line_free[0];
      v = add_frame(0, t, seq_t'(3 + i), seq_t'(3 + i), VRD_GOOD);
      if (at_line_rate) begin
        for (longint c = hdr_at + 10 + i; c < v; c += 45 + (c % 8)) commit_plan.push_back(c);
      end else begin
        case (i)
          8: commit_plan.push_back(hdr_at);
          9: commit_plan.push_back(hdr_at - 2);
          10: commit_plan.push_back(hdr_at + 1);
          11: commit_plan.push_back(v - 3);
          default: commit_plan.push_back(hdr_at + 22 + i);
        endcase
        // Every request but those in the gap and after the header finds a
        // word or the verdict due at its boundary
        if (i != 9 && i != 10) loads_want++;
      end
      t = v + 8;
    end
    run_out(100);
    live_check_line = -1;
    $display("  skid loads %0d, cycles %0d, longest run %0d", skid_loads, skid_cycles,
             skid_run_max);
    if (commits_req < 12) fail("fewer commits than planned");
    if (at_line_rate) begin
      // At this rate at most seven words come back to back
      if (skid_loads == 0) fail("no commit went out ahead of a live word");
      if (skid_run_max > 7) fail("the skid stayed full across an idle cycle");
    end else begin
      expect_count("skid loads", skid_loads, loads_want);
    end
    end_test(1);
  endtask

  // Commits during replays. Line A's copy of each long packet fails at its
  // end, and line B's copy, six cycles behind, is replayed from its buffer.
  // The requests fall on eight consecutive cycles of the replays, so every
  // word position of a BBO is hit once, the last word's read included.
  task automatic t_commit_replay();
    longint base;
    longint v;
    start_test("commit_replay", 42, 2000);
    gap_pct = 0;
    book.all_bbo = 1;
    book.default_msgs = 1;
    base = warm_up(0, 4, 6) + 100;
    commit_first_check = 1;
    replay_gap_check = 1;
    for (int i = 0; i < 8; i++) begin
      book.msgs_of[4+i] = 45;
      v = add_frame(0, base, seq_t'(4 + i), seq_t'(4 + i), VRD_FCS);
      void'(add_frame(1, base + 6, seq_t'(4 + i), seq_t'(4 + i), VRD_GOOD));
      commit_plan.push_back(v + 40 + i);
      base += 500;
    end
    run_out(600);
    expect_count("withdrawn", n_withdrawn, 8);
    expect_count("lost", loss_total, 0);
    expect_count("commits", commits_seen, 8);
    // The first packet after reset is replayed as well
    expect_count("replays checked", replays_checked, 9);
    end_test(1);
  endtask

  // Line A's copy of a 12-BBO packet fails at its end in cycle v, and line
  // B's copy, 60 cycles behind, is replayed. The forwarder is idle from v + 1
  // on, so the replay's start must be on the output in v + 2, its first word
  // in v + 3, and one token a cycle follows. In the first two rounds line B's
  // copy fails too, in cycle vb, while the replay still lags its line: every
  // word read up to vb - 1 has left by vb, and the withdrawal is on the
  // output in vb + 1. Line A then repeats the packet, good.
  task automatic t_replay_start_after_withdrawal();
    longint base;
    longint va;
    longint vb;
    int unsigned rounds;
    start_test("replay_start_after_withdrawal", 43, 2000);
    gap_pct = 0;
    book.all_bbo = 1;
    book.default_msgs = 1;
    void'(warm_up(0, 4, 0));
    rounds = 0;
    for (int i = 0; i < 3; i++) begin
      seq_t s;
      line_field_t words[$];
      int live_at;
      s = seq_t'(4 + i);
      book.msgs_of[s] = 12;
      book.words(s, words);
      while (cycle < line_free[0] + 30 || cycle < line_free[1] + 30) @(posedge clk);
      base = cycle + 2;
      live_at = pkt_log.size();
      va = add_frame(0, base, s, s, VRD_FCS);
      vb = add_frame(1, base + 60, s, s, (i < 2) ? VRD_FCS : VRD_GOOD);
      if (i < 2) void'(add_frame(0, vb + 20, s, s, VRD_GOOD));
      while (cycle < line_free[0] + 10 || cycle < line_free[1] + 10 ||
             cycle < va + words.size() + 20)
      @(posedge clk);
      if (pkt_log.size() < live_at + 2) begin
        fail($sformatf("round %0d: %0d packets on the output", i, pkt_log.size() - live_at));
        continue;
      end
      if (pkt_log[live_at].seq != s || pkt_log[live_at].replayed ||
          pkt_log[live_at].verdict != VRD_FCS || pkt_log[live_at].end_at != va + 1)
        fail($sformatf("round %0d: live copy not withdrawn in v + 1", i));
      begin
        pkt_rec_t r;
        r = pkt_log[live_at+1];
        if (r.seq != s || !r.replayed) begin
          fail($sformatf("round %0d: packet after the withdrawal is not line B's replay", i));
          continue;
        end
        if (r.start_at != va + 2)
          fail($sformatf("round %0d: replay start in v + %0d, expected v + 2", i, r.start_at - va));
        if (r.first_word_at != va + 3)
          fail($sformatf(
               "round %0d: first replayed word in v + %0d, expected v + 3", i, r.first_word_at - va
               ));
        if (r.idle != 0) fail($sformatf("round %0d: replay had %0d idle cycles", i, r.idle));
        if (i < 2) begin
          if (r.verdict != VRD_FCS || r.end_at != vb + 1)
            fail($sformatf(
                 "round %0d: replay withdrawn in vb + %0d, expected vb + 1", i, r.end_at - vb));
          expect_count("words of the withdrawn replay", r.words, vb - va - 2);
        end else begin
          if (r.verdict != VRD_GOOD) fail($sformatf("round %0d: replay did not end good", i));
          expect_count("words of the good replay", r.words, words.size());
        end
      end
      rounds++;
    end
    run_out(300);
    expect_count("rounds checked", rounds, 3);
    expect_count("withdrawn", n_withdrawn, 5);
    expect_count("lost", loss_total, 0);
    end_test(1);
  endtask

  // Line B's captured copy of N fails in the cycles around the one in which
  // line A's live N-1 ends and the copy would become the next replay
  task automatic t_replay_head_fails_at_start();
    longint t;
    longint v;
    start_test("replay_head_fails_at_start", 30, 2000);
    gap_pct = 0;
    book.all_bbo = 1;
    book.default_msgs = 1;
    t = warm_up(0, 4, 0);
    for (int delta = -2; delta <= 2; delta++) begin
      seq_t n;
      n = seq_t'(10 * (delta + 3));
      book.msgs_of[n-1] = 4;
      while (cycle < line_free[0] + 30 || cycle < line_free[1] + 30) @(posedge clk);
      for (seq_t s = n - 9; s < n - 1; s++) begin
        void'(add_frame(0, cycle + 2, s, s, VRD_GOOD));
        void'(add_frame(1, cycle + 2, s, s, VRD_GOOD));
      end
      t = line_free[0] + 40;
      if (line_free[1] + 40 > t) t = line_free[1] + 40;
      v = add_frame(0, t, n - 1, n - 1, VRD_GOOD);
      void'(add_frame(1, v + 1 + delta - 2 - 8, n, n, VRD_FCS));
      t = add_frame(0, v + 8, n, n, VRD_GOOD);
      void'(add_frame(1, line_free[1], n - 1, n - 1, VRD_GOOD));
      void'(add_frame(0, line_free[0], n + 1, n + 1, VRD_GOOD));
      void'(add_frame(1, line_free[1], n + 1, n + 1, VRD_GOOD));
      while (cycle < line_free[0] + 100) @(posedge clk);
    end
    run_out(300);
    expect_count("lost", loss_total, 0);
    end_test(1);
  endtask

  // A gap found behind a long replay expires by the age of the packet after
  // it, so the backlog does not grow by a second window. Packets every 26
  // cycles and a window of 380 keep each line within its 16 descriptors.
  task automatic t_gap_behind_backlog();
    longint ta;
    longint tb;
    start_test("gap_behind_backlog", 31, 380);
    gap_pct = 0;
    book.all_bbo = 1;
    book.default_msgs = 1;
    book.msgs_of[10] = 45;
    ta = warm_up(0, 10, 6);
    if (line_free[0] > ta) ta = line_free[0];
    if (line_free[1] > ta + 6) ta = line_free[1] - 6;
    tb = add_frame(1, ta + 6, 10, 10, VRD_GOOD) + 8;
    ta = add_frame(0, ta, 10, 10, VRD_FCS) + 8;
    for (int s = 11; s < 50; s++) begin
      if (s != 16) begin
        void'(add_frame(0, ta, seq_t'(s), seq_t'(s), VRD_GOOD));
        void'(add_frame(1, tb, seq_t'(s), seq_t'(s), VRD_GOOD));
      end
      ta += 26;
      tb += 26;
    end
    run_out(600);
    expect_count("lost", loss_total, 1);
    end_test(1);
  endtask

  // Line B fills the gap on the last cycle of the window, or one cycle late.
  // A live start in the expiry cycle wins over the expiry.
  task automatic t_window_boundary(string name, int late);
    longint v;
    start_test(name, 32, 100);
    gap_pct = 0;
    book.all_bbo = 1;
    book.default_msgs = 1;
    void'(warm_up(0, 5, 0));
    while (cycle < line_free[0] + 30 || cycle < line_free[1] + 30) @(posedge clk);
    v = add_frame(0, cycle + 2, 6, 6, VRD_GOOD);
    void'(add_frame(1, v + 100 + late, 5, 5, VRD_GOOD));
    void'(add_frame(0, v + 300, 7, 7, VRD_GOOD));
    run_out(300);
    expect_count("lost", loss_total, late);
    expect_count("window expiries", stat_count[7], late);
    end_test(late == 0);
  endtask

  // Exact expiry cycles, by the rule that a window expires in the first cycle
  // of an open gap in which the age of a head that opens it (cycles since its
  // good verdict) is at least the window of that cycle. Line A alone sends 6,
  // 8 and 10, so gaps open at 5, 7 and 9 in turn:
  //  - gap at 5: the window rises from 60 to 120 after 50 cycles, then drops
  //    to 90 when 6 is 100 cycles old, and expires in that cycle;
  //  - gap at 7: 8 becomes the head when 6 has been replayed, with a verdict
  //    older than the gap, and its window of 90 runs from that verdict. Its
  //    40 words put the capture 42 cycles before the verdict;
  //  - gap at 9: the window drops to 20 while 8 is replayed, and 10 is older
  //    than that when it becomes the head, so the gap expires as it opens,
  //    the cycle its frame end is on the output.
  // Both arbiters must give these cycles. The short one's counter wraps
  // during the first gap.
  function automatic string cycle_list(longint cycles[$]);
    string text;
    text = "";
    foreach (cycles[i]) text = {text, (i == 0) ? "" : " ", $sformatf("%0d", cycles[i])};
    return text;
  endfunction

  task automatic t_window_exact();
    line_field_t words[$];
    longint t;
    longint v6;
    longint v8;
    longint v10;
    longint wrap_in;
    longint want[$];
    longint end_of[longint unsigned];
    start_test("window_exact_cycle", 37, 60);
    gap_pct = 0;
    book.all_bbo = 1;
    book.default_msgs = 1;
    book.msgs_of[8] = 5;
    void'(warm_up(0, 5, 0));
    while (cycle < line_free[0] + 30 || cycle < line_free[1] + 30) @(posedge clk);

    // Packet 6 ends good 70 cycles before the short counter wraps
    book.words(6, words);
    wrap_in = 70;
    t = cycle + 2;
    while (((t + 2 + words.size() + wrap_in - run_from) % (1 << SHORT_TIME_W)) != 0) t++;
    v6 = add_frame(0, t, 6, 6, VRD_GOOD);
    if (v6 != t + 2 + words.size()) fail("packet 6 does not end when planned");
    v8 = add_frame(0, v6 + 1, 8, 8, VRD_GOOD);
    v10 = add_frame(0, v8 + 1, 10, 10, VRD_GOOD);
    window_plan[v6+50] = 120;
    window_plan[v6+100] = 90;
    window_plan[v8+91] = 20;
    run_out(400);

    foreach (pkt_log[i]) if (pkt_log[i].verdict == VRD_GOOD) end_of[pkt_log[i].seq] = pkt_log[i].end_at;
    if (!end_of.exists(6) || !end_of.exists(8)) begin
      fail("packets 6 and 8 were not forwarded");
    end else begin
      // Premises of the expected cycles
      if (end_of[6] >= v8 + 90) fail("the gap at 7 opened after 8 was 90 cycles old");
      if (end_of[8] < v10 + 20) fail("10 was younger than the window when the gap at 9 opened");
      want = '{v6 + 100, v8 + 90, end_of[8]};
      for (int a = 0; a < 2; a++) begin
        string name;
        name = (a == 0) ? "arbiter" : "short-counter arbiter";
        if (expired_at[a] != want) begin
          fail($sformatf("%s expired in cycles %s, expected %s", name, cycle_list(expired_at[a]),
                         cycle_list(want)));
        end
        if (gap_open_at[a].size() != 3 || gap_open_at[a][1] != end_of[6] ||
            gap_open_at[a][2] != end_of[8]) begin
          fail($sformatf("%s opened gaps in cycles %s", name, cycle_list(gap_open_at[a])));
        end
      end
    end
    if (((v6 - run_from) >> SHORT_TIME_W) == ((v6 + 100 - run_from) >> SHORT_TIME_W))
      fail("the short counter did not wrap during the first gap");
    expect_count("lost", loss_total, 3);
    end_test(1);
  endtask

  // A buffered frame with more words than its header's message count allows
  // is cut at its reservation and withdrawn as bad. Line A's copy of 6 fails,
  // line B's overflowing copy is replayed and withdrawn, and line A repeats 6.
  task automatic t_count_overflow();
    longint t;
    start_test("count_overflow", 33, 2000);
    gap_pct = 0;
    book.all_bbo = 1;
    book.default_msgs = 1;
    book.msgs_of[6] = 30;
    void'(warm_up(0, 6, 0));
    while (cycle < line_free[0] + 30 || cycle < line_free[1] + 30) @(posedge clk);
    t = add_frame(0, cycle + 2, 6, 6, VRD_FCS);
    void'(add_frame(1, cycle + 7, 6, 6, VRD_GOOD, 1));
    led.copies[$].verdict = VRD_MSG_COUNT;
    t = add_frame(0, line_free[1] + 10, 6, 6, VRD_GOOD);
    for (int s = 7; s < 10; s++) t = add_frame(0, t, seq_t'(s), seq_t'(s), VRD_GOOD);
    run_out(400);
    expect_count("lost", loss_total, 0);
    expect_count("withdrawn", n_withdrawn, 2);
    end_test(1);
  endtask

  // Line A fills its buffer during a gap; its next packets are refused and
  // come from line B instead. Packets without messages use descriptors only,
  // so the queue's 128 descriptors bind. Packets of two BBOs reserve 16
  // words each, so the ring binds at 64 packets, before the queue.
  task automatic t_buffer_full(string name, int unsigned msgs, int unsigned fit);
    longint t;
    seq_t last;
    start_test(name, 34, 20000);
    gap_pct = 0;
    book.all_bbo = 1;
    book.default_msgs = 1;
    void'(warm_up(0, 4, 0));
    while (cycle < line_free[0] + 30 || cycle < line_free[1] + 30) @(posedge clk);
    last = seq_t'(5 + fit + 4);
    for (seq_t s = 4; s < last; s++) book.msgs_of[s] = msgs;
    t = cycle + 2;
    for (seq_t s = 5; s < last; s++) t = add_frame(0, t, s, s, VRD_GOOD);
    t = add_frame(1, t + 20, 4, 4, VRD_GOOD);
    for (seq_t s = last - 4; s < last; s++) t = add_frame(1, t, s, s, VRD_GOOD);
    run_out(longint'(fit) * longint'(msgs) * 20 + 400);
    expect_count("lost", loss_total, 0);
    expect_count("refused frames", stat_count[2], 4);
    end_test(1);
  endtask

  // A gap on both lines at 10GbE line rate with minimum-size frames (64
  // bytes, no message, one every 24 cycles). With the longest window that
  // the specification gives, both queues hold every packet until the
  // window expires and only the missing packet is lost. One cycle more and
  // line B refuses a packet that line A still forwards; two cycles more and
  // both lines refuse it in the same cycle (one pulse), so it is lost too.
  task automatic t_window_min_frames(string name, int unsigned window, int unsigned refused,
                                     int unsigned lost);
    longint t;
    start_test(name, 35, window);
    gap_pct = 0;
    book.all_bbo = 1;
    book.default_msgs = 1;
    void'(warm_up(0, 4, 0));
    while (cycle < line_free[0] + 30 || cycle < line_free[1] + 30) @(posedge clk);
    t = cycle + 2;
    // Packets 11 to 138 fill the queues behind the gap at 10
    if (lost > 0) refused_ok[10+128+1] = 1;
    for (seq_t s = 4; s < 4 + 200; s++) begin
      book.msgs_of[s] = 0;
      if (s != 10) begin
        void'(add_frame(0, t, s, s, VRD_GOOD));
        void'(add_frame(1, t, s, s, VRD_GOOD));
      end
      t += MIN_FRAME_CYCLES;
    end
    run_out(longint'(window) + 400);
    expect_count("refusal pulses", stat_count[2], refused);
    expect_count("lost", loss_total, 1 + lost);
    expect_count("window expiries", stat_count[7], 1 + lost);
    end_test(lost == 0);
  endtask

  // Both copies of packet 6 are over the Ethernet maximum and carry 400
  // words, more than the largest frame's 364: line A's live copy is
  // withdrawn, line B's captured copy keeps only its reservation, is
  // replayed and withdrawn at its verdict, and a later good copy on line A
  // is forwarded
  task automatic t_long_frame_copies();
    longint t;
    start_test("long_frame_copies", 36, 2000);
    gap_pct = 0;
    book.all_bbo = 1;
    book.default_msgs = 1;
    void'(warm_up(0, 6, 0));
    while (cycle < line_free[0] + 30 || cycle < line_free[1] + 30) @(posedge clk);
    book.msgs_of[6] = 50;
    t = add_frame(0, cycle + 2, 6, 6, VRD_LONG);
    void'(add_frame(1, cycle + 7, 6, 6, VRD_LONG));
    run_out(100);
    book.msgs_of[6] = 1;
    t = add_frame(0, cycle + 2, 6, 6, VRD_GOOD);
    for (int s = 7; s < 10; s++) t = add_frame(0, t, seq_t'(s), seq_t'(s), VRD_GOOD);
    run_out(400);
    expect_count("lost", loss_total, 0);
    expect_count("withdrawn", n_withdrawn, 2);
    end_test(1);
  endtask

  // Line A repeats a packet and then delivers an older one while B's long
  // packet is live; both are refused by the line-order rule
  task automatic t_line_order_drop();
    longint t;
    longint ta;
    start_test("line_order_drop", 29, 2000);
    t = warm_up(0, 5, 0);
    book.msgs_of[5] = 40;
    book.msgs_of[6] = 1;
    while (cycle < line_free[0] + 20 || cycle < line_free[1] + 20) @(posedge clk);
    t  = add_frame(1, cycle + 2, 5, 5, VRD_GOOD);
    ta = add_frame(0, cycle + 12, 6, 6, VRD_GOOD);
    ta = add_frame(0, ta, 6, 6, VRD_GOOD);
    ta = add_frame(0, ta, 5, 5, VRD_GOOD);
    if (led.copies[$].hdr_cycle >= t) fail("line A's frames do not fit in line B's long packet");
    for (int s = 6; s < 10; s++) t = add_frame(1, t, seq_t'(s), seq_t'(s), VRD_GOOD);
    run_out(300);
    expect_count("refused frames", stat_count[2], 2);
    expect_count("lost", loss_total, 0);
    end_test(1);
  endtask

  // Bad frames captured and removed while a gap holds the ring's head
  task automatic t_bad_frames_in_gap();
    longint t;
    start_test("bad_frames_in_gap", 24, 20000);
    t = warm_up(0, 4, 0);
    t = add_frame(0, t, 5, 5, VRD_FCS);
    t = add_frame(0, t, 5, 5, VRD_GOOD);
    // the bad frames are large, so their ring space must come back at each verdict
    for (int s = 6; s < 46; s++) begin
      book.msgs_of[100+s] = 20;
      t = add_frame(0, t, seq_t'(100 + s), seq_t'(s), VRD_FCS);
    end
    for (int s = 6; s < 19; s++) t = add_frame(0, t, seq_t'(s), seq_t'(s), VRD_GOOD);
    void'(add_frame(1, t + 20, 4, 4, VRD_GOOD));
    run_out(600);
    expect_count("lost", loss_total, 0);
    end_test(1);
  endtask

  // After reset the first frame carries a corrupted sequence. The arbiter must
  // wait for its verdict and then take the lowest good packet, line B's 50 or
  // line A's 51, whichever is complete first.
  task automatic t_resync_corrupt(string name, int unsigned seed, seq_t hdr_seq);
    longint t;
    longint tb;
    start_test(name, seed, 2000);
    t  = add_frame(0, cycle + 1, 50, hdr_seq, VRD_FCS);
    tb = cycle + 40;
    for (int s = 51; s < 60; s++) t = add_frame(0, t, seq_t'(s), seq_t'(s), VRD_GOOD);
    for (int s = 50; s < 60; s++) tb = add_frame(1, tb, seq_t'(s), seq_t'(s), VRD_GOOD);
    run_out(400);
    expect_count("lost", loss_total, 0);
    expect_count("withdrawn", n_withdrawn, 0);
    if (!have_good || first_good < 50 || first_good > 51)
      fail("first packet after reset is neither 50 nor 51");
    end_test(1);
  endtask

  // Both copies of one packet fail; the buffered one while it is replayed
  task automatic t_both_copies_bad();
    verdict_e bad[2][longint unsigned];
    bit lose[2][longint unsigned];
    longint t;
    start_test("both_copies_bad", 26, 300);
    t = warm_up(0, 4, 10);
    bad[0][6] = VRD_FCS;
    bad[1][6] = VRD_TRUNC;
    t = both_lines(4, 12, t, 10, bad, lose);
    run_out(600);
    expect_count("withdrawn", n_withdrawn, 2);
    expect_count("lost", loss_total, 1);
    end_test(1);
  endtask

  // A corrupted sequence above the expected one must not open a gap
  task automatic t_false_gap();
    verdict_e bad[2][longint unsigned];
    bit lose[2][longint unsigned];
    longint t;
    start_test("false_gap_corrupt_sequence", 27, 0);
    t = warm_up(0, 8, 20);
    while (cycle < line_free[0] + 50) @(posedge clk);
    t = add_frame(0, cycle + 2, 8, 11, VRD_FCS);
    void'(add_frame(1, cycle + 22, 8, 8, VRD_GOOD));
    lose[0][8] = 1;
    lose[1][8] = 1;
    t = both_lines(9, 8, t + 6, 20, bad, lose);
    run_out(300);
    expect_count("lost", loss_total, 0);
    expect_count("gaps opened", stat_count[5], 0);
    expect_count("window expiries", stat_count[7], 0);
    end_test(1);
  endtask

  // Random traffic on fixed seeds. Single: every sequence is faulted on one line
  // at most, so nothing may be lost. Multi: faults land on both lines.
  typedef struct {
    seq_t real_seq;
    seq_t hdr_seq;
    verdict_e verdict;
  } entry_t;

  typedef enum int {
    F_NONE,
    F_LOSE,
    F_FCS,
    F_CORRUPT,
    F_REPEAT,
    F_SWAP,
    F_COUNT
  } fault_e;

  entry_t plan[2][$];

  function automatic void plan_packet(int line, seq_t s, fault_e f);
    case (f)
      F_LOSE: ;
      F_FCS: plan[line].push_back('{s, s, VRD_FCS});
      F_CORRUPT: plan[line].push_back('{s, s + seq_t'($urandom_range(4)) - 2, VRD_FCS});
      F_REPEAT: begin
        plan[line].push_back('{s, s, VRD_GOOD});
        plan[line].push_back('{s, s, VRD_GOOD});
      end
      F_COUNT: plan[line].push_back('{s, s, VRD_MSG_COUNT});
      default: plan[line].push_back('{s, s, VRD_GOOD});
    endcase
  endfunction

  function automatic fault_e pick_fault(int unsigned pct);
    if ($urandom_range(99) >= pct) return F_NONE;
    return fault_e'($urandom_range(6, 1));
  endfunction

  task automatic t_random(string name, int unsigned seed, bit multi, int n);
    longint base;
    longint skew[2];
    int unsigned window;
    longint when[longint unsigned];
    fault_e f[2];

    start_test(name, seed, 0);
    window = multi ? (($urandom_range(3) == 0) ? 0 : $urandom_range(400, 10)) : 6000;
    gap_window = 24'(window);
    commit_en = 1;
    skew[0] = $urandom_range(multi ? 60 : 250);
    skew[1] = $urandom_range(multi ? 60 : 250);
    if ($urandom_range(3) == 0) skew[1] = skew[0];

    // Fault plan per line; a swap covers two sequences
    plan[0].delete();
    plan[1].delete();
    for (int i = 0; i < n; i++) begin
      seq_t s;
      s = seq_t'(1000 + i);
      if (multi) begin
        f[0] = pick_fault(12);
        f[1] = pick_fault(12);
        if ($urandom_range(99) < 3) begin
          f[0] = F_LOSE;
          f[1] = F_LOSE;
        end
      end else begin
        int l;
        l = $urandom_range(1);
        f[l] = pick_fault(15);
        f[1-l] = F_NONE;
      end
      if (i == n - 1) begin
        if (f[0] == F_SWAP) f[0] = F_NONE;
        if (f[1] == F_SWAP) f[1] = F_NONE;
      end
      if (f[0] == F_SWAP || f[1] == F_SWAP) begin
        for (int l = 0; l < 2; l++) begin
          if (f[l] == F_SWAP) begin
            plan_packet(l, s + 1, F_NONE);
            plan_packet(l, s, F_NONE);
          end else begin
            plan_packet(l, s, f[l]);
            plan_packet(l, s + 1, F_NONE);
          end
        end
        i++;
      end else begin
        for (int l = 0; l < 2; l++) plan_packet(l, s, f[l]);
      end
    end

    // Base times at line rate, then each line's own skew
    base = cycle + 4;
    for (int i = 0; i < n + 1; i++) begin
      seq_t s;
      s = seq_t'(1000 + i);
      when[s] = base;
      base += frame_cycles(s) + $urandom_range(6);
    end
    for (int l = 0; l < 2; l++) begin
      foreach (plan[l][j]) begin
        longint w;
        w = when[plan[l][j].real_seq] + skew[l] + $urandom_range(2);
        void'(add_frame(l, w, plan[l][j].real_seq, plan[l][j].hdr_seq, plan[l][j].verdict));
      end
    end
    run_out(multi ? 1200 : 800);
    if (!multi) expect_count("lost", loss_total, 0);
    $display("  window %0d skew %0d/%0d", window, skew[0], skew[1]);
    end_test(!multi);
  endtask

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    tests_passed = 0;
    tests_failed = 0;
    hdr_valid = '0;
    field_valid = '0;
    vrd_valid = '0;
    hdr = '0;
    field = '0;
    vrd = '0;
    commit_req = 1'b0;
    commit_epoch = '0;
    commit_en = 0;
    commit_acked = 0;
    led = new();
    book = new();
    gap_window = '0;
    live_check_line = -1;
    repeat (2) @(posedge clk);

    t_live_latency();
    t_tie_bad_fcs_a();
    t_skew_loss("skew_loss_b_behind", 13, 90, 10, 20);
    t_skew_loss("skew_loss_a_behind", 23, -90, 20, 10);
    t_loss_both();
    t_window_expiry_traffic();
    t_window_zero();
    t_reset_mid_traffic();
    t_murphi_reorder();
    t_murphi_long_bad();
    t_long_replay_small_packets();
    t_line_order_drop();
    t_window_boundary("window_boundary_in_time", 0);
    t_window_boundary("window_boundary_late", 1);
    t_window_exact();
    t_count_overflow();
    t_long_frame_copies();
    t_buffer_full("queue_full", 0, 128);
    t_buffer_full("ring_full", 2, 64);
    t_window_min_frames("window_min_frames", LONGEST_WINDOW, 0, 0);
    t_window_min_frames("window_min_frames_plus_1", LONGEST_WINDOW + 1, 1, 0);
    t_window_min_frames("window_min_frames_plus_2", LONGEST_WINDOW + 2, 1, 1);
    t_replay_head_fails_at_start();
    t_replay_start_after_withdrawal();
    t_gap_behind_backlog();
    t_bad_frames_in_gap();
    t_resync_corrupt("resync_corrupt_high", 25, 5000);
    t_resync_corrupt("resync_corrupt_low", 28, 45);
    t_both_copies_bad();
    t_false_gap();
    t_commit_long_live("commit_long_live", 10);
    t_commit_long_live("commit_long_live_full_rate", 0);
    t_commit_live("commit_live_back_to_back", 40, 0);
    t_commit_live("commit_live_line_rate", 41, 1);
    t_commit_replay();
    for (int seed = 1; seed <= 3; seed++) begin
      t_random($sformatf("random_single_%0d", seed), 100 + seed, 0, 500);
    end
    for (int seed = 1; seed <= 3; seed++) begin
      t_random($sformatf("random_multi_%0d", seed), 200 + seed, 1, 500);
    end

    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed > 0) $fatal(1, "arbiter unit tests failed");
    $finish;
  end

endmodule

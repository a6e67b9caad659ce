// Feed arbiter, stepped one cycle at a time over the parsers' events

// One parser event, presented to the arbiter in the given cycle
typedef enum int {
  PEV_HDR,
  PEV_WORD,
  PEV_VERDICT
} pev_kind_e;

class ut_ref_pev;
  pev_kind_e kind;
  cycle_t cycle;
  seq_t seq;
  int unsigned count;
  int unsigned msg_idx;
  msg_type_e mtype;
  int unsigned field;
  bit last;
  logic [31:0] data;
  verdict_e verdict;
endclass

// One message-stream token leaving the arbiter
class ut_ref_tok;
  tok_kind_e kind;
  cycle_t cycle;
  frame_id_t frame_id;
  int unsigned msg_idx;
  msg_type_e mtype;
  int unsigned field;
  bit last;
  longint unsigned data;
  // Port cycle the word's last byte was on its line, for latency
  cycle_t port_cycle;
endclass

// A packet captured in a standby buffer
class ut_ref_desc;
  seq_t seq;
  int unsigned count;
  ut_ref_pev word[$];
  bit verdict_known;
  cycle_t verdict_cycle;
  bit good;
  verdict_e verdict;
  bit writing;
endclass

typedef enum int {
  FWD_IDLE,
  FWD_LIVE,
  FWD_REPLAY
} fwd_e;

typedef enum int {
  LINE_IDLE,
  LINE_LIVE,
  LINE_CAPTURE,
  LINE_DROP
} line_use_e;

class ut_ref_arb;
  parameter int unsigned RING_WORDS = 1024;
  parameter int unsigned MAX_FRAME_WORDS = 364;
  parameter int unsigned DESC_DEPTH = 16;

  // Parser events waiting for their cycle
  ut_ref_pev pev[NUM_LINES][$];

  // Arbiter state
  seq_t expected;
  bit expected_known;
  bit resync;
  fwd_e fwd;
  int unsigned fwd_line;
  int unsigned replay_pos;
  // A replay picked while the slot was taken sends its start at the next
  // free slot, and reads its first word then
  bit start_waiting;
  // A resynchronisation sends its loss token and its start from the cycle
  // after the pick, the start a cycle behind the loss token
  bit start_hold;
  seq_t loss_count;
  ut_ref_desc queue[NUM_LINES][$];
  line_use_e line_use[NUM_LINES];
  int unsigned gap_timer;
  bit gap_open_r;
  frame_id_t frame_id;
  frame_id_t next_frame_id;
  int unsigned gap_window;

  // Commit insertion
  // Commit requests in order. The design holds a second COMMIT off while
  // one is in flight; the model keeps a queue so that none is lost if a
  // testbench writes faster than that.
  bit commit_req;
  epoch_t commit_epoch;
  epoch_t commit_q[$];
  bit at_boundary;

  // Output slot and skid. A token that cannot wait goes out one cycle late
  // while the slot is taken by a commit or by the skid's own token.
  bit skid_full;
  bit slot_taken;
  bit due;

  // Cover counts: picks that found the slot taken, the live header of the
  // same packet that a pick passed over, and replayed words sent as soon as
  // their line wrote them
  int unsigned picks_slot_taken;
  int unsigned live_passed_over;
  int unsigned caught_up_words;

  // Output. Each statistics bit pulses at most once a cycle, so events of one
  // kind on both lines in one cycle count once.
  ut_ref_tok tok_out[$];
  longint unsigned stat[8];
  bit [7:0] pulse;
  longint unsigned lost;
  cycle_t now;

  function new();
    reset(0);
  endfunction

  function void reset(cycle_t cycle);
    foreach (pev[l]) pev[l].delete();
    foreach (queue[l]) queue[l].delete();
    foreach (line_use[l]) line_use[l] = LINE_IDLE;
    expected = '0;
    expected_known = 1'b0;
    resync = 1'b1;
    fwd = FWD_IDLE;
    fwd_line = 0;
    replay_pos = 0;
    start_waiting = 1'b0;
    start_hold = 1'b0;
    loss_count = '0;
    gap_timer = 0;
    gap_open_r = 1'b0;
    frame_id = '0;
    next_frame_id = '0;
    gap_window = 1024;
    commit_req = 1'b0;
    commit_epoch = '0;
    commit_q.delete();
    at_boundary = 1'b1;
    skid_full = 1'b0;
    slot_taken = 1'b0;
    due = 1'b0;
    picks_slot_taken = 0;
    live_passed_over = 0;
    caught_up_words = 0;
    tok_out.delete();
    foreach (stat[i]) stat[i] = 0;
    lost = 0;
    now = cycle;
  endfunction

  function void request_commit(epoch_t epoch);
    commit_q.push_back(epoch);
    commit_req = 1'b1;
    commit_epoch = commit_q[0];
  endfunction

  function void add_event(int unsigned line, ut_ref_pev event_in);
    pev[line].push_back(event_in);
  endfunction

  // Nothing can change before the next parser event
  function bit quiet();
    return fwd == FWD_IDLE && queue[0].size() == 0 && queue[1].size() == 0 && !commit_req &&
           !skid_full;
  endfunction

  function cycle_t next_event_cycle();
    cycle_t next = '1;
    foreach (pev[l]) if (pev[l].size() > 0 && pev[l][0].cycle < next) next = pev[l][0].cycle;
    return next;
  endfunction

  // Step every cycle below the given one
  function void run_until(cycle_t cycle);
    while (now < cycle) begin
      if (quiet()) begin
        cycle_t next = next_event_cycle();
        if (next > now) now = (next < cycle) ? next : cycle;
        if (now >= cycle) break;
      end
      step();
      now++;
    end
  endfunction

  // A token that cannot wait (live start, word or end, end of a withdrawn
  // replay) passes through the skid when the slot is taken
  function void emit(tok_kind_e kind, longint unsigned data, ut_ref_pev word, bit urgent = 1'b0);
    ut_ref_tok tok = new();
    tok.kind = kind;
    tok.cycle = now + 1;
    if (urgent) begin
      tok.cycle = now + 1 + slot_taken;
      due = 1'b1;
    end
    tok.frame_id = frame_id;
    tok.data = data;
    tok.msg_idx = 0;
    tok.mtype = MSG_BBO;
    tok.field = 0;
    tok.last = 1'b0;
    tok.port_cycle = now;
    if (word != null && kind == TOK_FIELD) begin
      tok.msg_idx = word.msg_idx;
      tok.mtype = word.mtype;
      tok.field = word.field;
      tok.last = word.last;
      tok.data = word.data;
      tok.port_cycle = word.cycle - 1;
    end
    if (kind == TOK_FIELD) at_boundary = word.last;
    if (kind == TOK_FRAME_START) begin
      tok.msg_idx = word == null ? 0 : word.count;
      at_boundary = 1'b1;
    end
    if (kind == TOK_FRAME_END) at_boundary = 1'b1;
    tok_out.push_back(tok);
  endfunction

  // A frame reserves eight words a message, at most one maximum frame
  function int unsigned reservation(int unsigned count);
    return 8 * count < MAX_FRAME_WORDS ? 8 * count : MAX_FRAME_WORDS;
  endfunction

  function int unsigned ring_used(int unsigned line);
    int unsigned used = 0;
    for (int i = 0; i < queue[line].size(); i++) used += reservation(queue[line][i].count);
    return used;
  endfunction

  function bit head_good(int unsigned line);
    return queue[line].size() > 0 && queue[line][0].verdict_known && queue[line][0].good;
  endfunction

  function void start_frame(seq_t seq, int unsigned count, bit live);
    ut_ref_pev header = new();
    header.count = count;
    frame_id = next_frame_id;
    next_frame_id = next_frame_id + 1'b1;
    emit(TOK_FRAME_START, seq, header, live);
    pulse[0] = 1'b1;
  endfunction

  // One cycle of the arbiter
  function void step();
    ut_ref_pev here[NUM_LINES];
    bit token_sent;
    bit started;
    bit gap_open;
    bit idle_at_start;
    bit gap_candidate;

    foreach (here[l]) begin
      here[l] = null;
      if (pev[l].size() > 0 && pev[l][0].cycle == now) here[l] = pev[l].pop_front();
    end
    token_sent = 1'b0;
    started = 1'b0;
    idle_at_start = fwd == FWD_IDLE;
    pulse = '0;

    // Commit at a boundary, judged on the tokens of earlier cycles
    due = 1'b0;
    slot_taken = skid_full;
    if (commit_req && at_boundary && !skid_full) begin
      emit(TOK_COMMIT, commit_q.pop_front(), null);
      commit_req = commit_q.size() > 0;
      if (commit_req) commit_epoch = commit_q[0];
      slot_taken = 1'b1;
    end

    // A gap is judged on the state at the start of the cycle
    gap_candidate = 1'b0;
    if (!resync && idle_at_start)
      for (int l = 0; l < NUM_LINES; l++)
        if (head_good(l) && queue[l][0].seq > expected) gap_candidate = 1'b1;

    // Verdicts and words
    for (int l = 0; l < NUM_LINES; l++) begin
      if (here[l] == null || here[l].kind == PEV_HDR) continue;
      case (line_use[l])
        LINE_LIVE: begin
          if (here[l].kind == PEV_WORD) begin
            emit(TOK_FIELD, 0, here[l], 1'b1);
            token_sent = 1'b1;
          end else begin
            emit(TOK_FRAME_END, here[l].verdict, null, 1'b1);
            token_sent = 1'b1;
            if (here[l].verdict == VRD_GOOD) expected = expected + 1'b1;
            else pulse[3] = 1'b1;
            fwd = FWD_IDLE;
            line_use[l] = LINE_IDLE;
          end
        end
        LINE_CAPTURE: begin
          ut_ref_desc tail = queue[l][$];
          if (here[l].kind == PEV_WORD) begin
            tail.word.push_back(here[l]);
          end else begin
            line_use[l] = LINE_IDLE;
            tail.writing = 1'b0;
            if (here[l].verdict == VRD_GOOD) begin
              tail.verdict_known = 1'b1;
              tail.verdict_cycle = now;
              tail.good = 1'b1;
              tail.verdict = VRD_GOOD;
            end else if (fwd == FWD_REPLAY && fwd_line == l && queue[l].size() == 1) begin
              // Nothing is sent for a replay whose start has not left yet
              if (!start_waiting) begin
                emit(TOK_FRAME_END, here[l].verdict, null, 1'b1);
                token_sent = 1'b1;
                pulse[3] = 1'b1;
              end
              start_waiting = 1'b0;
              fwd = FWD_IDLE;
              void'(queue[l].pop_back());
            end else begin
              void'(queue[l].pop_back());
            end
          end
        end
        default: begin
          if (here[l].kind == PEV_VERDICT) line_use[l] = LINE_IDLE;
        end
      endcase
    end

    // Start of a packet. Queue heads come first even when the slot is
    // taken, and the replay's start then waits for a free slot.
    if (idle_at_start) begin
      if (!resync) begin
        for (int l = 0; l < NUM_LINES && !started; l++) begin
          if (queue[l].size() > 0 && queue[l][0].seq == expected) begin
            fwd = FWD_REPLAY;
            fwd_line = l;
            replay_pos = 0;
            start_waiting = 1'b1;
            started = 1'b1;
            if (slot_taken) picks_slot_taken++;
            foreach (here[other])
              if (here[other] != null && here[other].kind == PEV_HDR && here[other].seq == expected)
                live_passed_over++;
          end
        end
        for (int l = 0; l < NUM_LINES && !started; l++) begin
          if (here[l] != null && here[l].kind == PEV_HDR && here[l].seq == expected) begin
            fwd = FWD_LIVE;
            fwd_line = l;
            line_use[l] = LINE_LIVE;
            start_frame(expected, here[l].count, 1'b1);
            started = 1'b1;
            here[l] = null;
          end
        end
        if (started) begin
          if (gap_open_r) pulse[6] = 1'b1;
          if (fwd == FWD_LIVE) token_sent = 1'b1;
        end
      end else begin
        int low = -1;
        for (int l = 0; l < NUM_LINES; l++) begin
          if (queue[l].size() == 0) continue;
          if (low < 0 || queue[l][0].seq < queue[low][0].seq) low = l;
        end
        // The head is picked in the cycle after its good verdict at the
        // earliest, and its loss count is registered for the next cycle
        if (low >= 0 && head_good(low) && queue[low][0].verdict_cycle < now &&
            !(expected_known && queue[low][0].seq < expected)) begin
          loss_count = '0;
          if (expected_known && expected < queue[low][0].seq) begin
            loss_count = queue[low][0].seq - expected;
          end
          expected = queue[low][0].seq;
          expected_known = 1'b1;
          resync = 1'b0;
          fwd = FWD_REPLAY;
          fwd_line = low;
          replay_pos = 0;
          start_waiting = 1'b1;
          start_hold = 1'b1;
          started = 1'b1;
        end
      end
    end

    // Loss token of a resynchronisation, then the start of a picked replay,
    // each in the first free slot
    if (fwd == FWD_REPLAY && start_waiting && start_hold) begin
      start_hold = 1'b0;
    end else if (fwd == FWD_REPLAY && start_waiting && loss_count != 0) begin
      if (!slot_taken && !token_sent) begin
        emit(TOK_LOSS, loss_count, null);
        lost += loss_count;
        loss_count = '0;
        token_sent = 1'b1;
      end
    end else if (fwd == FWD_REPLAY && start_waiting && !slot_taken && !token_sent) begin
      start_frame(expected, queue[fwd_line][0].count, 1'b0);
      pulse[4] = 1'b1;
      start_waiting = 1'b0;
      token_sent = 1'b1;
    end

    // Headers that did not start a live packet
    for (int l = 0; l < NUM_LINES; l++) begin
      if (here[l] == null || here[l].kind != PEV_HDR) continue;
      if (expected_known && here[l].seq < expected) begin
        pulse[1] = 1'b1;
        line_use[l] = LINE_DROP;
      end else if (queue[l].size() > 0 && here[l].seq <= queue[l][$].seq) begin
        pulse[2] = 1'b1;
        line_use[l] = LINE_DROP;
      end else if (queue[l].size() < DESC_DEPTH &&
                   RING_WORDS - ring_used(l) >= reservation(here[l].count)) begin
        ut_ref_desc desc = new();
        desc.seq = here[l].seq;
        desc.count = here[l].count;
        desc.verdict_known = 1'b0;
        desc.good = 1'b0;
        desc.writing = 1'b1;
        queue[l].push_back(desc);
        line_use[l] = LINE_CAPTURE;
      end else begin
        pulse[2] = 1'b1;
        line_use[l] = LINE_DROP;
      end
    end

    // Replay, one token a cycle. A word written in cycle p is read from
    // p + 1 and takes the slot after its read, so a replay that has caught
    // up with its line sends each word in p + 2 and has it on o_tok in p + 3.
    // When a commit takes the slot, the design holds the next read a cycle,
    // so the replay simply loses that slot and its skid empties at once.
    if (fwd == FWD_REPLAY && !start_waiting && !started && !token_sent && !slot_taken) begin
      ut_ref_desc head = queue[fwd_line][0];
      if (replay_pos < head.word.size() && head.word[replay_pos].cycle + 2 <= now) begin
        if (head.word[replay_pos].cycle + 2 == now) caught_up_words++;
        emit(TOK_FIELD, 0, head.word[replay_pos]);
        replay_pos++;
        token_sent = 1'b1;
      end else if (replay_pos == head.word.size() && head.verdict_known && head.good) begin
        emit(TOK_FRAME_END, VRD_GOOD, null);
        token_sent = 1'b1;
        expected = expected + 1'b1;
        void'(queue[fwd_line].pop_front());
        fwd = FWD_IDLE;
      end
    end

    // Buffered duplicates
    if (expected_known) begin
      for (int l = 0; l < NUM_LINES; l++) begin
        if (queue[l].size() == 0) continue;
        if (fwd == FWD_REPLAY && fwd_line == l) continue;
        if (queue[l][0].seq < expected) begin
          pulse[1] = 1'b1;
          if (queue[l][0].writing) line_use[l] = LINE_DROP;
          void'(queue[l].pop_front());
        end
      end
    end

    // Gap window
    gap_open = gap_candidate && !started;
    if (gap_open) begin
      if (!gap_open_r) pulse[5] = 1'b1;
      if (gap_timer >= gap_window) begin
        pulse[7] = 1'b1;
        resync = 1'b1;
      end
      gap_timer++;
    end else begin
      gap_timer = 0;
    end
    gap_open_r = gap_open;

    foreach (pulse[i]) stat[i] += pulse[i];

    // Skid stays full only while a token that cannot wait keeps coming
    skid_full = slot_taken && due;
  endfunction

endclass

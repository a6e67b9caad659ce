// One bank of the integrity monitor, holding the message and lane records of
// the 16 tags whose low bits select it. Each aligned cycle's events of the
// bank wait in a small queue and are applied in timestamp and stage order, up
// to two a cycle when they touch different records. A scan visits one row of
// records a cycle and retires triggers that waited past their deadline.
module ut_mon_bank
  import ut_pkg::*;
  import ut_mon_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_push,
    input  qentry_t                    i_entry,
    input  mts_t                       i_idle_time,
    input  mts_t                       i_idle_stall_age,
    input  row_t                       i_scan_row,
    input  mon_map_t  [NUM_STAGES-1:0] i_map,
    input  mon_win_t  [NUM_STAGES-1:0] i_win,
    input  dl_t       [NUM_STAGES-1:0] i_dl,
    output bank_vio_t                  o_fifo_vio,
    output bank_vio_t                  o_chk_vio_a,
    output bank_vio_t                  o_chk_vio_b,
    output bank_vio_t                  o_scan_vio
);

  // An event on its way through pick, apply and check
  typedef struct packed {
    logic   valid;
    stage_e stage;
    qev_t   ev;
    mts_t   ts;
    mts_t   stall_age_prev;
    logic   stall;
  } slot_t;

  // What applying an event found, and what it writes
  typedef struct packed {
    logic   prev_valid;
    stage_e prev_stage;
    mts_t   prev_ts;
    logic   prev_old;
    logic   reuse;
    lane_t  reuse_lane;
    mts_t   reuse_ts;
  } found_t;

  typedef struct packed {
    found_t found;
    logic msg_wr;
    msg_rec_t msg_new;
    logic lane_wr;
    lane_rec_t lane_new;
    logic lanes_clear;
  } apply_t;

  function automatic mts_t sat_inc(mts_t value);
    return (value == MTS_SAT) ? value : value + 1'b1;
  endfunction

  function automatic stage_e lowest_stage(logic [NUM_STAGES-1:0] mask);
    stage_e result = STG_INGRESS;
    for (int s = NUM_STAGES - 1; s >= 0; s--) begin
      if (mask[s]) result = stage_e'(s);
    end
    return result;
  endfunction

  function automatic logic [NUM_STAGES-1:0] stage_bit(stage_e stage);
    return NUM_STAGES'(1) << stage;
  endfunction

  function automatic logic is_msg_stage(stage_e stage);
    return 32'(stage) < NUM_MSG_STAGES;
  endfunction

  function automatic stage_e lane_stage(logic [LSTAGE_W-1:0] index);
    return stage_e'(32'(index) + NUM_MSG_STAGES);
  endfunction

  function automatic stage_e msg_stage(logic [MSTAGE_W-1:0] index);
    return stage_e'(32'(index));
  endfunction

  // Stage-indexed reads as full muxes: a 4-bit stage could otherwise read
  // past the end of a 12-entry array
  function automatic qev_t event_of(qev_t [NUM_STAGES-1:0] events, stage_e stage);
    qev_t result = '0;
    for (int s = 0; s < NUM_STAGES; s++) begin
      if (stage == stage_e'(s)) result = events[s];
    end
    return result;
  endfunction

  function automatic mon_map_t map_of(mon_map_t [NUM_STAGES-1:0] rows, stage_e stage);
    mon_map_t result = '0;
    for (int s = 0; s < NUM_STAGES; s++) begin
      if (stage == stage_e'(s)) result = rows[s];
    end
    return result;
  endfunction

  function automatic mon_win_t win_of(mon_win_t [NUM_STAGES-1:0] windows, stage_e stage);
    mon_win_t result = '0;
    for (int s = 0; s < NUM_STAGES; s++) begin
      if (stage == stage_e'(s)) result = windows[s];
    end
    return result;
  endfunction

  function automatic dl_t dl_of(dl_t [NUM_STAGES-1:0] limits, stage_e stage);
    dl_t result = '0;
    for (int s = 0; s < NUM_STAGES; s++) begin
      if (stage == stage_e'(s)) result = limits[s];
    end
    return result;
  endfunction

  function automatic logic allowed(logic [NUM_STAGES-1:0] prev_ok, stage_e stage);
    logic result = 1'b0;
    for (int s = 0; s < NUM_STAGES; s++) begin
      if (stage == stage_e'(s)) result = prev_ok[s];
    end
    return result;
  endfunction

  function automatic logic expired(dl_t limit, mts_t wait_time, mts_t wait_port);
    return (!limit.has_n || wait_time > MTS_W'(limit.max_n)) &&
        (!limit.has_p || wait_port > MTS_W'(limit.max_p));
  endfunction

  // Two events can be applied together when their records differ: different
  // rows, or two lane events on different lanes of one row
  function automatic logic disjoint(stage_e older, row_t older_row, lane_t older_lane,
                                    stage_e younger, row_t younger_row, lane_t younger_lane);
    if (older_row != younger_row) return 1'b1;
    return !is_msg_stage(older) && !is_msg_stage(younger) && (older_lane != younger_lane);
  endfunction

  // Previous stage and record writes of one event
  function automatic apply_t apply(stage_e stage, lane_t lane, logic last, mts_t ts,
                                   msg_rec_t m_cur, lane_rec_t [FANOUT-1:0] row_lanes);
    apply_t result;
    lane_rec_t l_cur;

    l_cur = row_lanes[lane];
    result = '0;
    result.found.prev_stage = STG_INGRESS;
    result.found.prev_ts = m_cur.ts;
    result.found.prev_old = m_cur.old;
    result.found.reuse_ts = m_cur.ts;

    if (stage == STG_INGRESS) begin
      if (m_cur.state == MSG_LIVE) begin
        result.found.reuse = 1'b1;
      end else begin
        for (int l = FANOUT - 1; l >= 0; l--) begin
          if (row_lanes[l].live) begin
            result.found.reuse      = 1'b1;
            result.found.reuse_lane = lane_t'(l);
            result.found.reuse_ts   = row_lanes[l].ts;
          end
        end
      end
      result.msg_wr        = 1'b1;
      result.msg_new.state = last ? MSG_IDLE : MSG_LIVE;
      result.msg_new.ts    = ts;
      result.lanes_clear   = 1'b1;
    end else if (is_msg_stage(stage)) begin
      result.found.prev_valid = (m_cur.state == MSG_LIVE);
      result.found.prev_stage = msg_stage(m_cur.stage);
      result.msg_wr = 1'b1;
      if (last) result.msg_new.state = MSG_IDLE;
      else if (stage == STG_BOOK) result.msg_new.state = MSG_FANNED;
      else result.msg_new.state = MSG_LIVE;
      result.msg_new.stage = stage[MSTAGE_W-1:0];
      result.msg_new.ts    = ts;
    end else begin
      if (l_cur.live) begin
        result.found.prev_valid = 1'b1;
        result.found.prev_stage = lane_stage(l_cur.stage);
        result.found.prev_ts    = l_cur.ts;
        result.found.prev_old   = l_cur.old;
      end else if (!l_cur.used && m_cur.state != MSG_IDLE) begin
        result.found.prev_valid = 1'b1;
        result.found.prev_stage = msg_stage(m_cur.stage);
      end
      result.lane_wr        = 1'b1;
      result.lane_new.live  = !last;
      result.lane_new.used  = 1'b1;
      result.lane_new.stage = LSTAGE_W'(32'(stage) - NUM_MSG_STAGES);
      result.lane_new.ts    = ts;
    end
    return result;
  endfunction

  // Queue, kept as a shift register so that the first two entries come
  // straight from flops. occ_r is its occupancy as a thermometer code.
  qentry_t queue_r[QUEUE_DEPTH];
  logic [QUEUE_DEPTH-1:0] occ_r;

  qentry_t head;
  qentry_t second;
  logic queue_full;
  logic push_ok;

  assign head       = queue_r[0];
  assign second     = queue_r[1];
  assign queue_full = occ_r[QUEUE_DEPTH-1];
  assign push_ok    = i_push && !queue_full;

  // Pick the first pending event, and the next one if it is disjoint
  logic pick_a;
  stage_e stage_a;
  qev_t ev_a;
  logic [NUM_STAGES-1:0] rest_a;
  logic cand_b;
  logic b_in_head;
  stage_e stage_b;
  qev_t ev_b;
  logic pick_b;
  logic [NUM_STAGES-1:0] rest_head;
  logic [NUM_STAGES-1:0] rest_second;
  logic pop_head;
  logic pop_second;

  always_comb begin
    pick_a = occ_r[0];
    stage_a = lowest_stage(head.mask);
    ev_a    = event_of(head.ev, stage_a);
    rest_a = head.mask & ~stage_bit(stage_a);

    b_in_head = (rest_a != '0);
    cand_b = pick_a && (b_in_head || occ_r[1]);
    stage_b = b_in_head ? lowest_stage(rest_a) : lowest_stage(second.mask);
    ev_b = b_in_head ? event_of(head.ev, stage_b) : event_of(second.ev, stage_b);
    pick_b = cand_b && disjoint(stage_a, ev_a.row, ev_a.lane, stage_b,
                                ev_b.row, ev_b.lane);

    rest_head = rest_a;
    rest_second = second.mask;
    if (pick_b && b_in_head) begin
      rest_head = rest_a & ~stage_bit(stage_b);
    end
    if (pick_b && !b_in_head) begin
      rest_second = second.mask & ~stage_bit(stage_b);
    end
    pop_head   = pick_a && (rest_head == '0);
    pop_second = pick_b && !b_in_head && (rest_second == '0);
  end

  // Shift out popped entries, then append the pushed one
  logic [QUEUE_DEPTH-1:0] occ_kept;
  logic [QUEUE_DEPTH-1:0] insert;

  always_comb begin
    occ_kept = occ_r;
    if (pop_second) occ_kept = occ_r >> 2;
    else if (pop_head) occ_kept = occ_r >> 1;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      insert[i] = push_ok && !occ_kept[i] && ((i == 0) || occ_kept[i-1]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (insert[i]) begin
        queue_r[i] <= i_entry;
      end else if (pop_second) begin
        if (i + 2 < QUEUE_DEPTH) queue_r[i] <= queue_r[i+2];
      end else if (pop_head) begin
        if (i + 1 < QUEUE_DEPTH) queue_r[i] <= queue_r[i+1];
        if (i == 0 && pick_b && !b_in_head) queue_r[0].mask <= rest_second;
      end else if (i == 0 && pick_a) begin
        queue_r[0].mask <= rest_head;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_r <= '0;
    end else begin
      occ_r <= occ_kept | insert;
    end
  end

  // A full queue drops the whole entry
  stage_e drop_stage;
  row_t drop_row;
  lane_t drop_lane;
  bank_vio_t fifo_vio_r;

  assign drop_stage = lowest_stage(i_entry.mask);

  always_comb begin
    drop_row  = '0;
    drop_lane = '0;
    for (int s = 0; s < NUM_STAGES; s++) begin
      if (drop_stage == stage_e'(s)) begin
        drop_row  = i_entry.ev[s].row;
        drop_lane = i_entry.ev[s].lane;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_vio_r <= '0;
    end else begin
      fifo_vio_r          <= '0;
      fifo_vio_r.valid    <= i_push && queue_full;
      fifo_vio_r.kind     <= VIO_FIFO_FULL;
      fifo_vio_r.stage    <= drop_stage;
      fifo_vio_r.row      <= drop_row;
      fifo_vio_r.lane     <= drop_lane;
      fifo_vio_r.no_prev  <= 1'b1;
      fifo_vio_r.ts_event <= i_entry.ts;
    end
  end

  // Picked events, slot a never younger than slot b
  slot_t pk_a_r;
  slot_t pk_b_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pk_a_r.valid <= 1'b0;
      pk_b_r.valid <= 1'b0;
    end else begin
      pk_a_r.valid <= pick_a;
      pk_b_r.valid <= pick_b;
    end
  end

  always_ff @(posedge i_clk) begin
    pk_a_r.stage          <= stage_a;
    pk_a_r.ev             <= ev_a;
    pk_a_r.ts             <= head.ts;
    pk_a_r.stall_age_prev <= head.stall_age_prev;
    pk_a_r.stall          <= head.stall;
    pk_b_r.stage          <= stage_b;
    pk_b_r.ev             <= ev_b;
    pk_b_r.ts             <= b_in_head ? head.ts : second.ts;
    pk_b_r.stall_age_prev <= b_in_head ? head.stall_age_prev : second.stall_age_prev;
    pk_b_r.stall          <= b_in_head ? head.stall : second.stall;
  end

  // Records
  msg_rec_t msg_r[BANK_TAGS];
  lane_rec_t [FANOUT-1:0] lane_r[BANK_TAGS];

  // Apply both slots against the records as they were before this cycle
  apply_t app_a;
  apply_t app_b;

  assign app_a = apply(
      pk_a_r.stage,
      pk_a_r.ev.lane,
      pk_a_r.ev.last,
      pk_a_r.ts,
      msg_r[pk_a_r.ev.row],
      lane_r[pk_a_r.ev.row]
  );
  assign app_b = apply(
      pk_b_r.stage,
      pk_b_r.ev.lane,
      pk_b_r.ev.last,
      pk_b_r.ts,
      msg_r[pk_b_r.ev.row],
      lane_r[pk_b_r.ev.row]
  );

  // Scan: bank time is one before the oldest event not yet applied
  mts_t scan_time;
  mts_t scan_stall_age;
  msg_rec_t s_msg;
  lane_rec_t [FANOUT-1:0] s_lanes;

  logic s_msg_expired;
  logic s_msg_old;
  logic [FANOUT-1:0] s_lane_expired;
  logic [FANOUT-1:0] s_lane_old;

  always_comb begin
    if (pk_a_r.valid) begin
      scan_time      = pk_a_r.ts - 1'b1;
      scan_stall_age = pk_a_r.stall_age_prev;
    end else if (pick_a) begin
      scan_time      = head.ts - 1'b1;
      scan_stall_age = head.stall_age_prev;
    end else begin
      scan_time      = i_idle_time;
      scan_stall_age = i_idle_stall_age;
    end
  end

  assign s_msg   = msg_r[i_scan_row];
  assign s_lanes = lane_r[i_scan_row];

  // A record stamped at scan_time + 1 was written by the current timestamp
  // and is skipped; its 17-bit difference would read as nearly full scale.
  always_comb begin
    mts_t wait_time;
    mts_t wait_port;
    logic fresh;

    fresh = (s_msg.ts == scan_time + 1'b1);
    wait_time = s_msg.old ? MTS_SAT : scan_time - s_msg.ts;
    wait_port = (scan_stall_age < wait_time) ? scan_stall_age : wait_time;
    s_msg_expired = (s_msg.state == MSG_LIVE) && !fresh &&
        expired(dl_of(i_dl, msg_stage(s_msg.stage)), wait_time, wait_port);
    s_msg_old = (s_msg.state != MSG_IDLE) && !fresh && !s_msg_expired && !s_msg.old &&
        wait_time[MON_WIN_W];

    for (int l = 0; l < FANOUT; l++) begin
      fresh = (s_lanes[l].ts == scan_time + 1'b1);
      wait_time = s_lanes[l].old ? MTS_SAT : scan_time - s_lanes[l].ts;
      wait_port = (scan_stall_age < wait_time) ? scan_stall_age : wait_time;
      s_lane_expired[l] = s_lanes[l].live && !fresh &&
          expired(dl_of(i_dl, lane_stage(s_lanes[l].stage)), wait_time, wait_port);
      s_lane_old[l] = s_lanes[l].live && !fresh && !s_lane_expired[l] && !s_lanes[l].old &&
          wait_time[MON_WIN_W];
    end
  end

  // Record writes. An event applied in the visit cycle wins over the scan.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < BANK_TAGS; r++) begin
        msg_r[r].state <= MSG_IDLE;
        msg_r[r].old   <= 1'b0;
        for (int l = 0; l < FANOUT; l++) begin
          lane_r[r][l].live <= 1'b0;
          lane_r[r][l].used <= 1'b0;
          lane_r[r][l].old  <= 1'b0;
        end
      end
    end else begin
      if (s_msg_expired) begin
        msg_r[i_scan_row].state <= MSG_IDLE;
      end
      if (s_msg_old) begin
        msg_r[i_scan_row].old <= 1'b1;
      end
      for (int l = 0; l < FANOUT; l++) begin
        if (s_lane_expired[l]) begin
          lane_r[i_scan_row][l].live <= 1'b0;
        end
        if (s_lane_old[l]) begin
          lane_r[i_scan_row][l].old <= 1'b1;
        end
      end

      if (pk_a_r.valid && app_a.msg_wr) begin
        msg_r[pk_a_r.ev.row] <= app_a.msg_new;
      end
      if (pk_a_r.valid && app_a.lane_wr) begin
        lane_r[pk_a_r.ev.row][pk_a_r.ev.lane] <= app_a.lane_new;
      end
      if (pk_a_r.valid && app_a.lanes_clear) begin
        lane_r[pk_a_r.ev.row] <= '0;
      end

      if (pk_b_r.valid && app_b.msg_wr) begin
        msg_r[pk_b_r.ev.row] <= app_b.msg_new;
      end
      if (pk_b_r.valid && app_b.lane_wr) begin
        lane_r[pk_b_r.ev.row][pk_b_r.ev.lane] <= app_b.lane_new;
      end
      if (pk_b_r.valid && app_b.lanes_clear) begin
        lane_r[pk_b_r.ev.row] <= '0;
      end
    end
  end

  // Scan violation: message record first, then lanes 0 to 3
  bank_vio_t scan_vio_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_vio_r <= '0;
    end else begin
      scan_vio_r          <= '0;
      scan_vio_r.kind     <= VIO_DEADLINE;
      scan_vio_r.row      <= i_scan_row;
      scan_vio_r.ts_event <= scan_time;
      if (s_msg_expired) begin
        scan_vio_r.valid   <= 1'b1;
        scan_vio_r.stage   <= msg_stage(s_msg.stage);
        scan_vio_r.ts_prev <= s_msg.ts;
      end else begin
        for (int l = FANOUT - 1; l >= 0; l--) begin
          if (s_lane_expired[l]) begin
            scan_vio_r.valid   <= 1'b1;
            scan_vio_r.stage   <= lane_stage(s_lanes[l].stage);
            scan_vio_r.lane    <= lane_t'(l);
            scan_vio_r.ts_prev <= s_lanes[l].ts;
          end
        end
      end
    end
  end

  // Checks, one cycle after apply, with the stall age of the event's own
  // timestamp
  typedef struct packed {
    logic   valid;
    stage_e stage;
    qev_t   ev;
    mts_t   ts;
    mts_t   stall_age;
    found_t found;
  } check_t;

  check_t ck_a_r;
  check_t ck_b_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ck_a_r.valid <= 1'b0;
      ck_b_r.valid <= 1'b0;
    end else begin
      ck_a_r.valid <= pk_a_r.valid;
      ck_b_r.valid <= pk_b_r.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    ck_a_r.stage     <= pk_a_r.stage;
    ck_a_r.ev        <= pk_a_r.ev;
    ck_a_r.ts        <= pk_a_r.ts;
    ck_a_r.stall_age <= pk_a_r.stall ? '0 : sat_inc(pk_a_r.stall_age_prev);
    ck_a_r.found     <= app_a.found;
    ck_b_r.stage     <= pk_b_r.stage;
    ck_b_r.ev        <= pk_b_r.ev;
    ck_b_r.ts        <= pk_b_r.ts;
    ck_b_r.stall_age <= pk_b_r.stall ? '0 : sat_inc(pk_b_r.stall_age_prev);
    ck_b_r.found     <= app_b.found;
  end

  function automatic bank_vio_t check(check_t ck, mon_map_t map_row, mon_win_t window);
    bank_vio_t result;
    mts_t elapsed;

    elapsed = ck.found.prev_old ? MTS_SAT : ck.ts - ck.found.prev_ts;
    if (port_stage(ck.stage) && ck.stall_age < elapsed) begin
      elapsed = ck.stall_age;
    end

    result          = '0;
    result.kind     = VIO_MAP;
    result.stage    = ck.stage;
    result.row      = ck.ev.row;
    result.lane     = ck.ev.lane;
    result.ts_prev  = ck.found.prev_ts;
    result.ts_event = ck.ts;

    if (ck.stage == STG_INGRESS) begin
      if (ck.found.reuse) begin
        result.valid   = 1'b1;
        result.kind    = VIO_TAG_REUSE;
        result.lane    = ck.found.reuse_lane;
        result.ts_prev = ck.found.reuse_ts;
      end else if (ck.ev.last && !map_row.end_ok) begin
        result.valid   = 1'b1;
        result.no_prev = 1'b1;
      end
    end else if (!ck.found.prev_valid) begin
      result.valid   = 1'b1;
      result.no_prev = 1'b1;
    end else if (!allowed(map_row.prev_ok, ck.found.prev_stage)) begin
      result.valid = 1'b1;
    end else if (elapsed < MTS_W'(window.min)) begin
      result.valid = 1'b1;
      result.kind  = VIO_EARLY;
    end else if (elapsed > MTS_W'(window.max)) begin
      result.valid = 1'b1;
      result.kind  = VIO_LATE;
    end else if (ck.ev.last && !map_row.end_ok) begin
      result.valid = 1'b1;
    end

    result.valid = result.valid && ck.valid;
    return result;
  endfunction

  bank_vio_t chk_vio_a_r;
  bank_vio_t chk_vio_b_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_vio_a_r <= '0;
      chk_vio_b_r <= '0;
    end else begin
      chk_vio_a_r <= check(ck_a_r, map_of(i_map, ck_a_r.stage), win_of(i_win, ck_a_r.stage));
      chk_vio_b_r <= check(ck_b_r, map_of(i_map, ck_b_r.stage), win_of(i_win, ck_b_r.stage));
    end
  end

  assign o_fifo_vio  = fifo_vio_r;
  assign o_chk_vio_a = chk_vio_a_r;
  assign o_chk_vio_b = chk_vio_b_r;
  assign o_scan_vio  = scan_vio_r;

`ifndef SYNTHESIS
  a_occupancy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((occ_r + 1'b1) & occ_r) == '0)
  else $error("ut_mon_bank: queue occupancy is not a thermometer code");

  a_head_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_a |-> head.mask != '0)
  else $error("ut_mon_bank: queue entry without an event");

  a_push_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> i_entry.mask != '0)
  else $error("ut_mon_bank: push without an event");

  a_b_with_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pk_b_r.valid |-> pk_a_r.valid)
  else $error("ut_mon_bank: second slot without the first");

  a_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pk_b_r.valid |-> disjoint(
      pk_a_r.stage, pk_a_r.ev.row, pk_a_r.ev.lane, pk_b_r.stage, pk_b_r.ev.row, pk_b_r.ev.lane
  ))
  else $error("ut_mon_bank: two events on one record in one cycle");

  a_slot_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pk_b_r.valid |->
      MTS_W'(pk_b_r.ts - pk_a_r.ts) < (MTS_W'(1) << MON_WIN_W))
  else $error("ut_mon_bank: second slot older than the first");

  a_msg_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pk_a_r.valid |->
      msg_r[pk_a_r.ev.row].state inside {MSG_IDLE, MSG_LIVE, MSG_FANNED})
  else $error("ut_mon_bank: message record in an unknown state");

  a_live_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pk_a_r.valid && lane_r[pk_a_r.ev.row][pk_a_r.ev.lane].live |->
      lane_r[pk_a_r.ev.row][pk_a_r.ev.lane].used)
  else $error("ut_mon_bank: live lane not marked used");
`endif

endmodule

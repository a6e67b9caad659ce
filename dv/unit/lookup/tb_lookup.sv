// Instrument lookup unit testbench
`timescale 1ns / 1ps

module tb_lookup;
  import ut_pkg::*;

  localparam longint unsigned WATCHDOG_CYCLES = 12_000_000;
  localparam int unsigned COLLIDE_KEYS = 12;
  localparam int unsigned WAY_ENTRIES = ut_lookup_pkg::WAY_DEPTH;
  localparam int unsigned GONE_KEYS = 4096;
  localparam int unsigned CHURN_SETS = 12;
  localparam int unsigned CHURN_REPLACEMENTS = 6000;
  localparam int unsigned ENTRY_VALID_BIT = INST_ID_W + SLOT_W;

  typedef enum int {
    MODE_IDLE,
    MODE_STREAM,
    MODE_DENSE
  } mode_e;

  typedef struct {
    longint unsigned due;
    inst_id_t key;
    bit either;
    bit hit;
    slot_t slot;
  } expect_t;

  logic clk;
  logic rst_n;
  logic tok_valid;
  msg_tok_t tok;
  logic res_valid;
  lk_res_t res;
  logic cmd_valid;
  lk_cmd_t cmd;
  logic cmd_busy;
  logic cmd_done;
  lk_result_e cmd_result;
  logic init_done;
  logic stat_miss;

  ut_inst_lookup dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_tok_valid (tok_valid),
      .i_tok       (tok),
      .o_res_valid (res_valid),
      .o_res       (res),
      .i_cmd_valid (cmd_valid),
      .i_cmd       (cmd),
      .o_cmd_busy  (cmd_busy),
      .o_cmd_done  (cmd_done),
      .o_cmd_result(cmd_result),
      .o_init_done (init_done),
      .o_stat_miss (stat_miss)
  );

  // Reference: the key set as an associative array
  slot_t model[inst_id_t];
  inst_id_t key_list[$];
  inst_id_t gone_list[$];

  longint unsigned cycle;
  int passed;
  int failed;
  int lookups_checked;
  int hits_checked;
  mode_e mode;
  bit cmd_active;
  inst_id_t cmd_key;
  expect_t expect_q[$];
  int max_stash;
  longint unsigned max_cmd_cycles;
  longint unsigned max_idle_cmd_cycles;
  inst_id_t collide[COLLIDE_KEYS];
  int churn_full;
  int replay_direct;
  int replay_path;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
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

  // Stash occupancy seen, for coverage only
  always @(posedge clk) begin
    if (rst_n && ($countones(dut.u_engine.stash_valid_r) > max_stash)) begin
      max_stash = $countones(dut.u_engine.stash_valid_r);
    end
  end

  // Stashed keys that went back to a way, for coverage only
  always @(posedge clk) begin
    if (rst_n && dut.u_engine.placed && dut.u_engine.replay_r) begin
      if (dut.u_engine.state_r == dut.u_engine.ST_PLACE) replay_direct++;
      else replay_path++;
    end
  end

  // ---------------------------------------------------------------------------
  // Stream driver
  // ---------------------------------------------------------------------------
  msg_type_e msg_type;
  int field_next;
  int field_count;
  msg_idx_t msg_index;

  function automatic int message_words(msg_type_e t);
    case (t)
      MSG_BBO: return 8;
      MSG_TRADE: return 6;
      MSG_STATUS: return 4;
      default: return 2;
    endcase
  endfunction

  function automatic inst_id_t pick_key();
    int choice = $urandom_range(0, 99);
    if (cmd_active && choice < 15) begin
      return cmd_key;
    end
    if (key_list.size() > 0 && choice < 75) begin
      return key_list[$urandom_range(0, key_list.size()-1)];
    end
    if (gone_list.size() > 0 && choice < 90) begin
      return gone_list[$urandom_range(0, gone_list.size()-1)];
    end
    return $urandom();
  endfunction

  function automatic void send_field(msg_type_e t, int field, bit last, inst_id_t key);
    expect_t item;
    tok_valid = 1'b1;
    tok = '0;
    tok.kind = TOK_FIELD;
    tok.msg_idx = msg_index;
    tok.mtype = t;
    tok.field = field_t'(field);
    tok.last = last;
    tok.data = {32'h0, (field == 1) ? key : 32'($urandom())};
    if (field == 1 && t != MSG_HEARTBEAT) begin
      item.due = cycle + LOOKUP_LAT;
      item.key = key;
      item.either = cmd_active && (key == cmd_key);
      item.hit = model.exists(key);
      item.slot = item.hit ? model[key] : '0;
      expect_q.push_back(item);
    end
  endfunction

  always @(negedge clk) begin
    tok_valid = 1'b0;
    tok = '0;
    if (rst_n) begin
      case (mode)
        MODE_STREAM: begin
          if (field_next == 0) begin
            randcase
              3: msg_type = MSG_BBO;
              2: msg_type = MSG_STATUS;
              1: msg_type = MSG_TRADE;
              1: msg_type = MSG_HEARTBEAT;
            endcase
            field_count = message_words(msg_type);
            msg_index++;
          end
          // Gaps inside and between messages now and then
          if ($urandom_range(0, 9) != 0) begin
            send_field(msg_type, field_next, field_next == field_count - 1, pick_key());
            field_next = (field_next + 1) % field_count;
          end
        end
        MODE_DENSE: begin
          if ($urandom_range(0, 2) != 0) begin
            send_field(MSG_BBO, 1, 1'b0, pick_key());
          end
        end
        default: ;
      endcase
    end
  end

  // Results
  always @(posedge clk) begin : monitor
    expect_t item;
    if (rst_n) begin
      check(stat_miss == (res_valid && !res.hit), "miss count follows the result");
      if (res_valid) begin
        if (expect_q.size() == 0) begin
          check(1'b0, "result without a lookup");
        end else begin
          item = expect_q.pop_front();
          check(item.due == cycle, $sformatf("result latency for %08h", item.key));
          lookups_checked++;
          if (!item.either) begin
            check(res.hit == item.hit, $sformatf(
                  "hit for %08h: got %0b want %0b", item.key, res.hit, item.hit));
            if (item.hit && res.hit) begin
              check(res.slot == item.slot, $sformatf(
                    "slot for %08h: got %0d want %0d", item.key, res.slot, item.slot));
              hits_checked++;
            end
          end
        end
      end else if (expect_q.size() > 0) begin
        check(expect_q[0].due > cycle, "result missing");
        if (expect_q[0].due <= cycle) void'(expect_q.pop_front());
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  task automatic run_cmd(lk_op_e op, inst_id_t key, slot_t slot, output lk_result_e result);
    longint unsigned start;
    bit after_walk;
    @(negedge clk);
    while (cmd_busy) @(negedge clk);
    cmd_valid = 1'b1;
    cmd.op = op;
    cmd.key = key;
    cmd.slot = slot;
    cmd_active = 1'b1;
    cmd_key = key;
    start = cycle;
    after_walk = init_done;
    @(negedge clk);
    cmd_valid = 1'b0;
    check(cmd_busy, "busy the cycle after the command");
    while (!cmd_done) begin
      check(cmd_busy, "busy until done");
      @(negedge clk);
    end
    result = cmd_result;
    if (after_walk && cycle - start > max_cmd_cycles) max_cmd_cycles = cycle - start;
    if (after_walk && mode == MODE_IDLE && cycle - start > max_idle_cmd_cycles) begin
      max_idle_cmd_cycles = cycle - start;
    end
    // Keep the key ambiguous through the done cycle
    @(posedge clk);
    cmd_active = 1'b0;
  endtask

  function automatic void model_insert(inst_id_t key, slot_t slot);
    int index[$];
    model[key] = slot;
    key_list.push_back(key);
    index = gone_list.find_first_index(x) with (x == key);
    if (index.size() > 0) gone_list.delete(index[0]);
  endfunction

  function automatic void model_delete(inst_id_t key);
    int index[$];
    model.delete(key);
    index = key_list.find_first_index(x) with (x == key);
    if (index.size() > 0) key_list.delete(index[0]);
    gone_list.push_back(key);
    if (gone_list.size() > GONE_KEYS) void'(gone_list.pop_front());
  endfunction

  // Insert with the result the model allows; FULL is only accepted where noted
  task automatic insert_checked(inst_id_t key, slot_t slot, bit allow_full,
                                output lk_result_e result);
    bit present = model.exists(key);
    run_cmd(LKC_INSERT, key, slot, result);
    if (present) begin
      check(result == LKR_DUPLICATE, $sformatf("insert of present %08h gave %s", key, result.name()
            ));
    end else if (result == LKR_OK) begin
      model_insert(key, slot);
      passed++;
    end else begin
      check(allow_full && result == LKR_FULL, $sformatf("insert of %08h gave %s", key, result.name()
            ));
    end
  endtask

  task automatic delete_checked(inst_id_t key);
    lk_result_e result;
    bit present = model.exists(key);
    run_cmd(LKC_DELETE, key, '0, result);
    check(result == (present ? LKR_OK : LKR_ABSENT), $sformatf(
          "delete of %08h gave %s", key, result.name()));
    if (present) model_delete(key);
  endtask

  task automatic expect_insert(inst_id_t key, slot_t slot, lk_result_e want);
    lk_result_e result;
    run_cmd(LKC_INSERT, key, slot, result);
    check(result == want, $sformatf("insert %08h gave %s, want %s", key, result.name(), want.name()
          ));
    if (result == LKR_OK) model_insert(key, slot);
  endtask

  // Looks every stored key up, a few cycles apart, and waits for the results
  task automatic sweep();
    mode_e saved = mode;
    mode = MODE_IDLE;
    repeat (LOOKUP_LAT + 2) @(negedge clk);
    foreach (key_list[i]) begin
      @(negedge clk);
      #0.1 send_field(MSG_STATUS, 1, 1'b0, key_list[i]);
      @(negedge clk);
    end
    repeat (LOOKUP_LAT + 2) @(negedge clk);
    mode = saved;
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    mode = MODE_IDLE;
    cmd_valid = 1'b0;
    repeat (3) @(negedge clk);
    expect_q.delete();
    model.delete();
    key_list.delete();
    gone_list.delete();
    rst_n = 1'b1;
  endtask

  // The walk's result is only visible as RAM contents: no entry left valid
  task automatic wait_init();
    int stale_entries;
    while (!init_done) @(negedge clk);
    stale_entries = 0;
    for (int i = 0; i < WAY_ENTRIES; i++) begin
      if (dut.g_way[0].u_ram.g_array.mem_r[i][ENTRY_VALID_BIT]) stale_entries++;
      if (dut.g_way[1].u_ram.g_array.mem_r[i][ENTRY_VALID_BIT]) stale_entries++;
    end
    check(stale_entries == 0, $sformatf("%0d entries valid after the walk", stale_entries));
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_after_reset();
    lk_result_e result;
    // A lookup in the first cycle after reset and during the walk misses
    reset_dut();
    #0.1 send_field(MSG_BBO, 1, 1'b0, 32'h1234_5678);
    @(negedge clk);
    repeat (20) begin
      #0.1 send_field(MSG_STATUS, 1, 1'b0, $urandom());
      @(negedge clk);
    end
    check(!init_done, "walk still running");
    // A command issued during the walk waits for it
    fork
      run_cmd(LKC_INSERT, 32'hCAFE_0001, 10'd5, result);
      wait_init();
    join
    check(init_done, "command finished after the walk");
    check(result == LKR_OK, "first insert after reset");
    model_insert(32'hCAFE_0001, 10'd5);
    sweep();
  endtask

  task automatic test_collisions();
    lk_result_e result;
    reset_dut();
    wait_init();
    $readmemh("collide.hex", collide);
    // Two take the ways, eight the stash, then the table is full for them
    for (int i = 0; i < 10; i++) begin
      expect_insert(collide[i], slot_t'(100 + i), LKR_OK);
    end
    check($countones(dut.u_engine.stash_valid_r) == STASH_ENTRIES, "stash filled");
    expect_insert(collide[10], 10'd110, LKR_FULL);
    expect_insert(collide[3], 10'd200, LKR_DUPLICATE);
    expect_insert(collide[0], 10'd201, LKR_DUPLICATE);
    sweep();
    // A delete from a way refills it from the stash
    delete_checked(collide[0]);
    check($countones(dut.u_engine.stash_valid_r) == STASH_ENTRIES - 1, "stash refilled a way");
    expect_insert(collide[10], 10'd110, LKR_OK);
    expect_insert(collide[11], 10'd111, LKR_FULL);
    // Delete from the stash, then an absent key
    delete_checked(collide[7]);
    delete_checked(collide[7]);
    delete_checked(32'hDEAD_BEEF);
    expect_insert(collide[11], 10'd111, LKR_OK);
    sweep();
    // Same again with lookups running, at stream rate and denser
    for (int round = 0; round < 6; round++) begin
      mode = (round % 2 == 0) ? MODE_STREAM : MODE_DENSE;
      for (int i = 0; i < COLLIDE_KEYS; i++) begin
        delete_checked(collide[(i+round)%COLLIDE_KEYS]);
      end
      for (int i = 0; i < COLLIDE_KEYS; i++) begin
        insert_checked(collide[i], slot_t'(i), 1'b1, result);
      end
    end
    mode = MODE_IDLE;
    sweep();
  endtask

  // Way index of a key, from the hash matrices
  function automatic int way_index(inst_id_t key, int way);
    int index = 0;
    for (int j = 0; j < ut_lookup_hash_pkg::HASH_BITS; j++) begin
      index |= int'(^(key & ut_lookup_hash_pkg::HASH_MATRIX[way][j])) << j;
    end
    return index;
  endfunction

  // A delete from a way offers the room to every stashed key, not only the
  // first. Group one (the collision keys) holds the ways at its entries and
  // stash entry 0, and group two, made from the same key differences over
  // another base, holds its own two entries and stash entries 1 and 2. A
  // delete in group two puts stash entry 1 back in a way, so the stash keeps
  // two keys and six more of group one fit before a refusal.
  task automatic test_replay_order();
    inst_id_t base;
    inst_id_t second[4];
    reset_dut();
    wait_init();
    $readmemh("collide.hex", collide);

    // Group two's base has other entries than group one in both ways
    base = collide[0];
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      base = collide[0] ^ (32'h1 << bit_index);
      if (way_index(base, 0) != way_index(collide[0], 0) &&
          way_index(base, 1) != way_index(collide[0], 1)) break;
    end
    for (int i = 0; i < 4; i++) second[i] = base ^ collide[0] ^ collide[i];
    for (int i = 0; i < 4; i++) begin
      check(way_index(second[i], 0) == way_index(base, 0) &&
                way_index(second[i], 1) == way_index(base, 1) &&
                way_index(collide[i], 0) == way_index(collide[0], 0) &&
                way_index(collide[i], 1) == way_index(collide[0], 1),
            $sformatf("replay keys %0d share their group's entries", i));
    end
    check(way_index(base, 0) != way_index(collide[0], 0) &&
              way_index(base, 1) != way_index(collide[0], 1),
          "replay groups apart in both ways");

    // Ways first, then stash entries 0, 1 and 2
    expect_insert(collide[0], 10'd300, LKR_OK);
    expect_insert(collide[1], 10'd301, LKR_OK);
    expect_insert(collide[2], 10'd302, LKR_OK);
    expect_insert(second[0], 10'd310, LKR_OK);
    expect_insert(second[1], 10'd311, LKR_OK);
    expect_insert(second[2], 10'd312, LKR_OK);
    expect_insert(second[3], 10'd313, LKR_OK);
    sweep();

    // Stash entry 0 finds no room, entry 1 takes the freed way-0 entry and
    // entry 2 then finds both of its entries taken
    delete_checked(second[0]);
    sweep();

    // Two keys stay stashed, so six more of group one fit and the seventh is refused
    for (int i = 3; i < 9; i++) expect_insert(collide[i], slot_t'(320 + i), LKR_OK);
    expect_insert(collide[9], 10'd329, LKR_FULL);
    sweep();
  endtask

  task automatic test_consecutive();
    lk_result_e result;
    reset_dut();
    wait_init();
    max_stash = 0;
    mode = MODE_STREAM;
    for (int i = 0; i < NUM_INSTRUMENTS; i++) begin
      insert_checked(32'h0004_0000 + i, slot_t'(NUM_INSTRUMENTS - 1 - i), 1'b0, result);
    end
    check(model.num() == NUM_INSTRUMENTS, "1024 consecutive IDs fit");
    check(max_stash == 0, "consecutive IDs need no stash");
    sweep();
    for (int i = 0; i < NUM_INSTRUMENTS; i += 2) begin
      delete_checked(32'h0004_0000 + i);
    end
    mode = MODE_IDLE;
    sweep();
  endtask

  task automatic test_fill();
    lk_result_e result;
    int first_full;
    reset_dut();
    wait_init();
    max_stash = 0;
    first_full = 0;
    mode = MODE_STREAM;
    // Fill with random IDs until the table reports full
    while (first_full == 0 && model.num() < 2 * WAY_ENTRIES + STASH_ENTRIES) begin
      inst_id_t key = $urandom();
      insert_checked(key, slot_t'(model.num() % NUM_INSTRUMENTS), 1'b1, result);
      if (result == LKR_FULL) first_full = model.num();
    end
    $display("random fill: first full after %0d keys, stash peak %0d", first_full, max_stash);
    check(first_full >= NUM_INSTRUMENTS, $sformatf(
          "table holds %0d keys, want %0d", first_full, NUM_INSTRUMENTS));
    check(max_stash == STASH_ENTRIES, "stash used to the full");
    // Deletes and inserts mixed with dense lookups at a full table
    for (int i = 0; i < 300; i++) begin
      mode = (i % 50 < 5) ? MODE_DENSE : MODE_STREAM;
      if ($urandom_range(0, 1) == 0 && key_list.size() > 0) begin
        delete_checked(key_list[$urandom_range(0, key_list.size()-1)]);
      end else begin
        insert_checked($urandom(), slot_t'($urandom()), 1'b1, result);
      end
    end
    mode = MODE_IDLE;
    sweep();
  endtask

  function automatic inst_id_t fresh_key();
    inst_id_t key;
    do key = $urandom(); while (model.exists(key));
    return key;
  endfunction

  // Every slot holds a key, and one at a time a random slot's key is deleted
  // and a new one inserted on that slot. Every insert must succeed.
  task automatic test_churn();
    lk_result_e result;
    inst_id_t slot_key[NUM_INSTRUMENTS];
    churn_full = 0;
    for (int set = 0; set < CHURN_SETS; set++) begin
      int first_full = 0;
      reset_dut();
      wait_init();
      max_stash = 0;
      mode = MODE_STREAM;
      for (int s = 0; s < NUM_INSTRUMENTS; s++) begin
        slot_key[s] = fresh_key();
        insert_checked(slot_key[s], slot_t'(s), 1'b0, result);
      end
      check(model.num() == NUM_INSTRUMENTS, "churn starts with every slot taken");
      for (int i = 0; i < CHURN_REPLACEMENTS; i++) begin
        int unsigned s = $urandom_range(0, NUM_INSTRUMENTS - 1);
        mode = (i % 100 < 10) ? MODE_DENSE : MODE_STREAM;
        delete_checked(slot_key[s]);
        slot_key[s] = fresh_key();
        insert_checked(slot_key[s], slot_t'(s), 1'b0, result);
        if (result != LKR_OK) begin
          churn_full++;
          if (first_full == 0) first_full = i + 1;
        end
      end
      if (first_full > 0) begin
        $display("churn key set %0d: first refusal at replacement %0d, stash peak %0d", set,
                 first_full, max_stash);
      end else begin
        $display("churn key set %0d: no refusal, stash peak %0d", set, max_stash);
      end
      mode = MODE_IDLE;
      sweep();
    end
    $display("churn: %0d refused inserts in %0d replacements over %0d key sets", churn_full,
             CHURN_SETS * CHURN_REPLACEMENTS, CHURN_SETS);
  endtask

  task automatic test_storm();
    lk_result_e result;
    reset_dut();
    wait_init();
    mode = MODE_STREAM;
    for (int i = 0; i < 3000; i++) begin
      randcase
        5: insert_checked(pick_key(), slot_t'($urandom()), 1'b1, result);
        3: delete_checked(pick_key());
        1: begin
          // Command right after the lookup token, and duplicates
          if (key_list.size() > 0) begin
            insert_checked(key_list[0], 10'd1, 1'b0, result);
          end
        end
      endcase
    end
    // Reset in mid-traffic, then everything is gone
    mode = MODE_STREAM;
    repeat (50) @(negedge clk);
    begin
      inst_id_t old_keys[$] = key_list;
      reset_dut();
      mode = MODE_STREAM;
      foreach (old_keys[i]) gone_list.push_back(old_keys[i]);
      wait_init();
      repeat (200) @(negedge clk);
      mode = MODE_IDLE;
    end
    expect_insert(32'h5151_0001, 10'd3, LKR_OK);
    sweep();
  endtask

  initial begin
    cycle = 0;
    passed = 0;
    failed = 0;
    mode = MODE_IDLE;
    tok_valid = 1'b0;
    tok = '0;
    cmd_valid = 1'b0;
    cmd = '0;
    cmd_active = 1'b0;
    field_next = 0;
    field_count = 2;
    msg_index = '0;
    msg_type = MSG_HEARTBEAT;
    max_stash = 0;
    replay_direct = 0;
    replay_path = 0;
    max_cmd_cycles = 0;
    max_idle_cmd_cycles = 0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);

    test_after_reset();
    test_collisions();
    test_replay_order();
    test_consecutive();
    test_fill();
    test_churn();
    test_storm();

    repeat (10) @(negedge clk);
    check(expect_q.size() == 0, "every lookup answered");
    $display("stashed keys back in a way: %0d directly, %0d on a path", replay_direct, replay_path);
    check(replay_direct > 0 && replay_path > 0, "stashed keys go back both ways");
    $display("lookups checked %0d, hits %0d, cycles %0d", lookups_checked, hits_checked, cycle);
    $display("longest command %0d cycles, %0d without lookups", max_cmd_cycles,
             max_idle_cmd_cycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "lookup test failed");
    $finish;
  end

endmodule

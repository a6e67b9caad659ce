// Invariant checkers, active in every test
module ut_tb_invariants
  import ut_pkg::*;
  import ut_tb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_ord_valid,
    input logic i_ord_ready,
    input logic i_ord_last,
    input logic i_ord_abort,
    input logic i_kill
);

  int unsigned next_burst;
  bit order_id_seen[order_id_t];
  bit group_done[logic [SEQ_W+MSG_IDX_W+15:0]];
  seq_t last_seq;
  bit last_seq_valid;
  int unsigned checked_groups;
  int unsigned burst_epoch;

  int unsigned kill_beats;

  initial begin
    next_burst = 0;
    last_seq_valid = 0;
    checked_groups = 0;
    burst_epoch = 0;
    kill_beats = 0;
  end

  function automatic void restart();
    next_burst = 0;
    order_id_seen.delete();
    group_done.delete();
    last_seq_valid = 0;
  endfunction

  // Bursts, as the session model closes them
  always @(posedge i_clk) begin
    while (next_burst < bursts.size()) begin
      check_burst(bursts[next_burst]);
      next_burst++;
    end
  end

  function automatic int commit_index(epoch_t epoch);
    for (int i = commits.size() - 1; i >= 0; i--)
      if (commits[i].accepted && commits[i].epoch == epoch) return i;
    return -1;
  endfunction

  function automatic void check_burst(tb_burst b);
    int unsigned starts[$];
    int unsigned legs[$];
    if (b.reset_epoch != burst_epoch) begin
      burst_epoch = b.reset_epoch;
      order_id_seen.delete();
      last_seq_valid = 0;
    end
    if (b.flush) begin
      if (b.beat[b.beat.size()-1].data != '0) fail("flush beat after reset carries data");
      return;
    end
    for (int i = 0; i < b.beat.size(); i++) if (!is_kill_beat(b, i)) check_trace(b, i);
    if (b.abort) return;

    // Every order from a bad frame is aborted
    if (!good_end_cycle.exists(b.beat[0].rec.seq) ||
        good_end_cycle[b.beat[0].rec.seq] > b.last_cycle)
      fail($sformatf("burst of packet %0d ended unaborted at %0d without a good copy ended before it",
                     b.beat[0].rec.seq, b.last_cycle));

    // Unique and in order
    if (last_seq_valid && b.beat[0].rec.seq <= last_seq)
      fail($sformatf("burst of packet %0d follows a burst of packet %0d", b.beat[0].rec.seq,
                     last_seq));
    last_seq = b.beat[0].rec.seq;
    last_seq_valid = 1;
    group_starts(b, starts, legs);
    foreach (starts[g]) begin
      ord_rec_t rec = b.beat[starts[g]].rec;
      logic [SEQ_W+MSG_IDX_W+15:0] key = {rec.seq, msg_idx_t'(rec.msg_idx), 16'(rec.pair)};
      if (group_done.exists(key))
        fail($sformatf("second group for one message and pair: %s", rec_str(rec)));
      group_done[key] = 1;
      if (g >= 1 && rec.msg_idx < b.beat[starts[g-1]].rec.msg_idx)
        fail($sformatf("groups out of message order in a burst: %s", rec_str(rec)));
      if (legs[g] < 2 || legs[g] > NUM_LEGS) begin
        fail($sformatf("group of %0d records in a sent burst: %s", legs[g], rec_str(rec)));
        continue;
      end
      check_epoch(b, starts[g], legs[g]);
      checked_groups++;
    end
  endfunction

  // Groups of a burst: a group starts at every leg a record and takes the
  // records that follow with legs 1 and 2 in turn
  function automatic void group_starts(tb_burst b, output int unsigned starts[$],
                                       output int unsigned legs[$]);
    starts.delete();
    legs.delete();
    foreach (b.beat[i]) begin
      if (is_kill_beat(b, i)) break;
      if (b.beat[i].rec.leg == 0 || starts.size() == 0) begin
        starts.push_back(i);
        legs.push_back(1);
      end else begin
        if (b.beat[i].rec.leg != legs[legs.size()-1])
          fail($sformatf("record of leg %0d after %0d records of its group: %s", b.beat[i].rec.leg,
                         legs[legs.size()-1], rec_str(b.beat[i].rec)));
        legs[legs.size()-1]++;
      end
    end
  endfunction

  // The beat that ends a burst cut by kill carries no record
  function automatic bit is_kill_beat(tb_burst b, int i);
    return b.abort && i == b.beat.size() - 1 && b.beat[i].data == '0;
  endfunction

  // Every order traces to one BBO message that had arrived before it
  function automatic void check_trace(tb_burst b, int i);
    ord_rec_t rec = b.beat[i].rec;
    logic [SEQ_W+MSG_IDX_W-1:0] key = msg_key(rec.seq, rec.msg_idx);
    if (!message_is_bbo.exists(key)) begin
      fail($sformatf("order traces to no BBO message: %s", rec_str(rec)));
      return;
    end
    if (decisive_cycle[key] >= b.beat[i].cycle)
      fail($sformatf("order at %0d precedes its decisive byte at %0d: %s", b.beat[i].cycle,
                     decisive_cycle[key], rec_str(rec)));
    if (rec.leg == 0) begin
      if (order_id_seen.exists(rec.order_id))
        fail($sformatf("order ID used twice since reset: %s", rec_str(rec)));
      order_id_seen[rec.order_id] = 1;
      if (rec.order_id[31:24] != rec.pair[7:0])
        fail($sformatf("order ID does not carry its pair: %s", rec_str(rec)));
    end
  endfunction

  function automatic string timing_of(logic [SEQ_W+MSG_IDX_W-1:0] key, epoch_t epoch);
    int index = commit_index(epoch);
    string text = $sformatf("message first word %0d, decisive byte %0d",
                            msg_first_cycle.exists(key) ? msg_first_cycle[key] : 0,
                            decisive_cycle.exists(key) ? decisive_cycle[key] : 0);
    if (index >= 0)
      text = {text, $sformatf(", COMMIT of epoch %0d written %0d, done %0d", epoch,
                              commits[index].write_cycle, commits[index].done_cycle)};
    return text;
  endfunction

  // Every decision uses one epoch, and the epochs in force around its message
  function automatic void check_epoch(tb_burst b, int i, int unsigned legs);
    ord_rec_t rec = b.beat[i].rec;
    ord_rec_t leg_b = b.beat[i+1].rec;
    logic [SEQ_W+MSG_IDX_W-1:0] key = msg_key(rec.seq, rec.msg_idx);
    int index = commit_index(rec.epoch);
    epoch_t in_force;
    epoch_t alternative;
    if (model.message_epoch(rec.seq, rec.msg_idx, in_force, alternative) &&
        rec.epoch != in_force && rec.epoch != alternative)
      fail($sformatf("epoch %0d where the model has %0d in force (or %0d): %s; %s", rec.epoch,
                     in_force, alternative, rec_str(rec), timing_of(key, rec.epoch)));
    if (index < 0) begin
      fail($sformatf("order carries epoch %0d that no commit made: %s", rec.epoch, rec_str(rec)));
      return;
    end
    for (int j = index + 1; j < commits.size(); j++) begin
      if (commits[j].accepted && commits[j].done_cycle != 0 && msg_first_cycle.exists(key) &&
          commits[j].done_cycle < msg_first_cycle[key])
        fail($sformatf("epoch %0d used though epoch %0d was in force before the message: %s",
                       rec.epoch, commits[j].epoch, rec_str(rec)));
    end
    if (commits[index].write_cycle >= b.beat[i].cycle)
      fail($sformatf("epoch %0d used before its commit was written: %s", rec.epoch,
                     rec_str(rec)));
    if (size_a_of.exists(rec.epoch) && size_a_of[rec.epoch].exists(rec.pair)) begin
      if (rec.action != ACT_EXIT && rec.action != ACT_DRAIN_EXIT &&
          (rec.qty != size_a_of[rec.epoch][rec.pair] ||
           leg_b.qty != size_b_of[rec.epoch][rec.pair]))
        fail($sformatf("entry sizes %0d/%0d are not those of epoch %0d (%0d/%0d): %s", rec.qty,
                       leg_b.qty, rec.epoch, size_a_of[rec.epoch][rec.pair],
                       size_b_of[rec.epoch][rec.pair], rec_str(rec)));
    end

    // A basket's group has leg c, with its own size, and a pair's has none
    if (basket_of.exists(rec.epoch) && basket_of[rec.epoch].exists(rec.pair)) begin
      bit basket = basket_of[rec.epoch][rec.pair];
      if (rec.action != ACT_EXIT && rec.action != ACT_DRAIN_EXIT && legs != (basket ? 3 : 2))
        fail($sformatf("entry of %0d legs where epoch %0d has a %s: %s", legs, rec.epoch,
                       basket ? "basket" : "pair", rec_str(rec)));
      else if (rec.action != ACT_EXIT && rec.action != ACT_DRAIN_EXIT && legs == 3 &&
               size_c_of.exists(rec.epoch) && size_c_of[rec.epoch].exists(rec.pair) &&
               b.beat[i+2].rec.qty != size_c_of[rec.epoch][rec.pair])
        fail($sformatf("entry leg c size %0d is not that of epoch %0d (%0d): %s", b.beat[i+2].rec.qty,
                       rec.epoch, size_c_of[rec.epoch][rec.pair], rec_str(rec)));
    end
  endfunction

  // o_kill against the model's KILL writes: a write that completes in cycle
  // w changes o_kill from w + 1, a timing the decision log's order relies
  // on. The model learns of a write a few cycles after it, so each change
  // is checked a while later against the port's history.
  localparam int unsigned KILL_CHECK_LAG = 16;
  bit kill_seen[cycle_t];
  int unsigned kill_writes_checked;
  initial kill_writes_checked = 0;
  final $display("INVARIANTS o_kill held to %0d KILL writes", kill_writes_checked);

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      kill_seen.delete();
    end else begin
      cycle_t at;
      bit value;
      kill_seen[now] = i_kill;
      if (now > KILL_CHECK_LAG) begin
        at = now - KILL_CHECK_LAG;
        if (kill_seen.exists(at - 1) && model.kill_apb_change(at, value)) begin
          kill_writes_checked++;
          if (kill_seen[at] != value || kill_seen[at-1] != model.kill_at(at - 1))
            fail($sformatf("o_kill is %0d in cycle %0d and %0d before it, the model has a KILL write change it to %0d there",
                           kill_seen[at], at, kill_seen[at-1], value));
        end
        kill_seen.delete(at - 1);
      end
    end
  end

  // No beat after kill except the aborting one. The beat on the port in the
  // first kill cycle was loaded before the builder saw kill, so it may still
  // go out as it is.
  bit kill_prev;
  bit loaded_before_kill;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      kill_beats = 0;
      kill_prev = 1;
      loaded_before_kill = 0;
    end else begin
      if (i_kill && !kill_prev) loaded_before_kill = i_ord_valid;
      if (i_ord_valid && i_ord_ready) begin
        if (i_kill && !loaded_before_kill) begin
          kill_beats++;
          if (!(i_ord_last && i_ord_abort))
            fail("order beat accepted while kill is set that is not an aborting last beat");
          else if (kill_beats > 1)
            fail("second order beat accepted while kill is set");
        end
        loaded_before_kill = 0;
      end
      if (!i_kill) kill_beats = 0;
      kill_prev = i_kill;
    end
  end

endmodule

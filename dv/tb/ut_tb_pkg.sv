// Top-level testbench records, stimulus reader and shared bookkeeping
package ut_tb_pkg;
  import ut_pkg::*;

  typedef longint unsigned cycle_t;

  parameter int unsigned NUM_LINES = 2;
  parameter int unsigned PACE_FULL = 0;
  parameter int unsigned PACE_LINE_RATE = 1000;

  // Line-rate pacing: 10GbE words per 360 MHz cycle, as credits per cycle
  parameter int unsigned LINE_CREDIT = 3125;
  parameter int unsigned WORD_COST = 3600;
  parameter int unsigned IFG_WORDS = 5;

  // Offset of the ask price's last byte in a BBO message
  parameter int unsigned ASK_PX_LAST = 23;

  // Order record fields, byte offsets from the record start
  typedef struct {
    order_id_t order_id;
    int unsigned leg;
    side_e side;
    action_e action;
    int unsigned byte7;
    inst_id_t inst_id;
    int unsigned qty;
    price_t price;
    int unsigned pair;
    epoch_t epoch;
    seq_t seq;
    int unsigned msg_idx;
    int unsigned frame_id;
    int unsigned slot;
    bit tail_zero;
  } ord_rec_t;

  function automatic logic [63:0] rec_bytes(logic [ORD_W-1:0] data, int first, int count);
    logic [63:0] value = '0;
    for (int i = 0; i < count; i++) value[8*i+:8] = data[8*(first+i)+:8];
    return value;
  endfunction

  function automatic ord_rec_t decode_record(logic [ORD_W-1:0] data);
    ord_rec_t rec;
    rec.order_id = order_id_t'(rec_bytes(data, 0, 4));
    rec.leg = int'(rec_bytes(data, 4, 1));
    rec.side = side_e'(data[40]);
    rec.action = action_e'(rec_bytes(data, 6, 1));
    rec.byte7 = int'(rec_bytes(data, 7, 1));
    rec.inst_id = inst_id_t'(rec_bytes(data, 8, 4));
    rec.qty = int'(rec_bytes(data, 12, 4));
    rec.price = price_t'(rec_bytes(data, 16, 4));
    rec.pair = int'(rec_bytes(data, 20, 2));
    rec.epoch = epoch_t'(rec_bytes(data, 22, 2));
    rec.seq = seq_t'(rec_bytes(data, 24, 8));
    rec.msg_idx = int'(rec_bytes(data, 32, 2));
    rec.frame_id = int'(rec_bytes(data, 34, 2));
    rec.slot = int'(rec_bytes(data, 36, 2));
    rec.tail_zero = (data[ORD_W-1:38*8] == '0);
    return rec;
  endfunction

  function automatic string rec_str(ord_rec_t rec);
    return $sformatf("id %0d leg %0d side %0d act %0d inst %08x qty %0d px %0d pair %0d ep %0d seq %0d msg %0d frame %0d slot %0d",
                     rec.order_id, rec.leg, rec.side, rec.action, rec.inst_id, rec.qty,
                     rec.price, rec.pair, rec.epoch, rec.seq, rec.msg_idx, rec.frame_id,
                     rec.slot);
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  class tb_frame;
    int unsigned line;
    cycle_t at;
    int unsigned ifg;
    int unsigned pace;
    bit err;
    string kind;
    int unsigned nbytes;
    seq_t seq;
    int unsigned count;
    int unsigned mark_idx[$];
    int unsigned mark_offset[$];
    logic [31:0] word[$];

    // Filled in by the driver
    cycle_t word_cycle[$];
    cycle_t start_cycle;
    cycle_t end_cycle;
    bit cut_by_reset;

    function bit good();
      return kind == "good" && !cut_by_reset;
    endfunction

    function logic [31:0] le32_at(int unsigned offset);
      logic [31:0] value;
      for (int i = 0; i < 4; i++) value[8*i+:8] = word[(offset+i)/4][8*((offset+i)%4)+:8];
      return value;
    endfunction

    function logic [KEEP_W-1:0] keep_of(int unsigned index);
      int unsigned rem;
      if (index + 1 < word.size()) return '1;
      rem = nbytes % 4;
      return rem == 0 ? 4'hf : 4'((1 << rem) - 1);
    endfunction
  endclass

  class tb_pair_cfg;
    int unsigned pair;
    bit enable;
    int unsigned slot_a;
    int unsigned slot_b;
    int beta;
    int unsigned k;
    int unsigned theta_in;
    int unsigned theta_out;
    longint unsigned seed_var;
    int unsigned warm_len;
    int unsigned qty_a;
    int unsigned hedge_tol;
    int unsigned cooldown;
    int unsigned rate;
    int unsigned burst;
    bit basket;
    int unsigned slot_c;
    int beta_c;
    bit weighted;
  endclass

  class tb_line_cfg;
    bit enable;
    int unsigned vlan_mode;
    int unsigned vlan_id;
    int unsigned udp_port;
    logic [31:0] group[$];
  endclass

  class tb_stim;
    string path;
    longint unsigned settings[string];
    tb_line_cfg line[NUM_LINES];
    int unsigned inst_slot[$];
    inst_id_t inst_id[$];
    longint unsigned inst_limit[$];
    tb_pair_cfg pair[$];
    int unsigned fanout_slot[$];
    int unsigned fanout_lane[$];
    int unsigned fanout_pair[$];
    // Instrument-table replacements for the test to make, in order
    int unsigned replace_slot[$];
    inst_id_t replace_id[$];
    tb_frame frame[NUM_LINES][$];
    // A capture that lists a WEIGHTED bit for any entry
    bit weighted_listed;

    function new();
      foreach (line[i]) line[i] = new();
    endfunction

    function bit read(string file_path);
      int fd;
      string key;
      int code;
      path = file_path;
      fd = $fopen(file_path, "r");
      if (fd == 0) begin
        $error("stimulus %s cannot be opened", file_path);
        return 0;
      end
      forever begin
        code = $fscanf(fd, "%s", key);
        if (code != 1) begin
          $error("stimulus %s ends without its end line", file_path);
          $fclose(fd);
          return 0;
        end
        if (key == "end") break;
        if (key == "#") begin
          void'($fgets(key, fd));
          continue;
        end
        if (!read_item(fd, key)) begin
          $fclose(fd);
          return 0;
        end
      end
      $fclose(fd);
      return 1;
    endfunction

    function bit read_item(int fd, string key);
      int code;
      case (key)
        "set": begin
          string name;
          longint unsigned value;
          code = $fscanf(fd, "%s %d", name, value);
          if (code != 2) return bad(key);
          settings[name] = value;
        end
        "line": begin
          int unsigned index, enable, mode, vid, port;
          code = $fscanf(fd, "%d %d %d %d %d", index, enable, mode, vid, port);
          if (code != 5 || index >= NUM_LINES) return bad(key);
          line[index].enable = enable[0];
          line[index].vlan_mode = mode;
          line[index].vlan_id = vid;
          line[index].udp_port = port;
        end
        "group": begin
          int unsigned index, gindex;
          logic [31:0] addr;
          code = $fscanf(fd, "%d %d %h", index, gindex, addr);
          if (code != 3 || index >= NUM_LINES) return bad(key);
          line[index].group.push_back(addr);
        end
        "inst": begin
          int unsigned slot;
          logic [31:0] id;
          longint unsigned limit;
          code = $fscanf(fd, "%d %h %d", slot, id, limit);
          if (code != 3) return bad(key);
          inst_slot.push_back(slot);
          inst_id.push_back(id);
          inst_limit.push_back(limit);
        end
        "pair": begin
          tb_pair_cfg cfg = new();
          int unsigned enable;
          code = $fscanf(fd, "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
                         cfg.pair, enable, cfg.slot_a, cfg.slot_b, cfg.beta, cfg.k,
                         cfg.theta_in, cfg.theta_out, cfg.seed_var, cfg.warm_len, cfg.qty_a,
                         cfg.hedge_tol, cfg.cooldown, cfg.rate, cfg.burst);
          if (code != 15) return bad(key);
          cfg.enable = enable[0];
          pair.push_back(cfg);
        end
        // Leg c of an entry listed before. With on clear the test switches it on itself.
        "basket": begin
          int unsigned pair_id, on, slot_c;
          int beta_c;
          bit found = 0;
          code = $fscanf(fd, "%d %d %d %d", pair_id, on, slot_c, beta_c);
          if (code != 4) return bad(key);
          foreach (pair[i]) begin
            if (pair[i].pair != pair_id) continue;
            pair[i].basket = on[0];
            pair[i].slot_c = slot_c;
            pair[i].beta_c = beta_c;
            found = 1;
          end
          if (!found) return bad(key);
        end
        // WEIGHTED bit of an entry listed before
        "weighted": begin
          int unsigned pair_id, on;
          bit found = 0;
          code = $fscanf(fd, "%d %d", pair_id, on);
          if (code != 2) return bad(key);
          foreach (pair[i]) begin
            if (pair[i].pair != pair_id) continue;
            pair[i].weighted = on[0];
            found = 1;
          end
          if (!found) return bad(key);
          weighted_listed = 1;
        end
        "fanout": begin
          int unsigned slot, lane, pair_id;
          code = $fscanf(fd, "%d %d %d", slot, lane, pair_id);
          if (code != 3) return bad(key);
          fanout_slot.push_back(slot);
          fanout_lane.push_back(lane);
          fanout_pair.push_back(pair_id);
        end
        "replace": begin
          int unsigned slot;
          logic [31:0] id;
          code = $fscanf(fd, "%d %h", slot, id);
          if (code != 2) return bad(key);
          replace_slot.push_back(slot);
          replace_id.push_back(id);
        end
        "frame": begin
          tb_frame f = new();
          int unsigned err, nmarks, words;
          longint unsigned at;
          code = $fscanf(fd, "%d %d %d %d %d %s %d %d %d %d", f.line, at, f.ifg, f.pace, err,
                         f.kind, f.nbytes, f.seq, f.count, nmarks);
          if (code != 10 || f.line >= NUM_LINES) return bad(key);
          f.at = at;
          f.err = err[0];
          for (int i = 0; i < nmarks; i++) begin
            string mark;
            int unsigned index, offset;
            code = $fscanf(fd, "%s %d %d", mark, index, offset);
            if (code != 3 || mark != "mark") return bad(key);
            f.mark_idx.push_back(index);
            f.mark_offset.push_back(offset);
          end
          words = (f.nbytes + 3) / 4;
          for (int i = 0; i < words; i++) begin
            logic [31:0] value;
            code = $fscanf(fd, "%h", value);
            if (code != 1) return bad(key);
            f.word.push_back(value);
          end
          frame[f.line].push_back(f);
        end
        default: return bad(key);
      endcase
      return 1;
    endfunction

    function bit bad(string key);
      $error("stimulus %s: malformed '%s' item", path, key);
      return 0;
    endfunction

    function longint unsigned get(string name, longint unsigned fallback = 0);
      return settings.exists(name) ? settings[name] : fallback;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // What the port monitors saw
  // ---------------------------------------------------------------------------
  class tb_beat;
    logic [ORD_W-1:0] data;
    ord_rec_t rec;
    bit last;
    bit abort;
    cycle_t cycle;
    cycle_t offered_cycle;
    cycle_t ready_low_at;
  endclass

  class tb_burst;
    tb_beat beat[$];
    bit abort;
    bit flush;
    cycle_t first_cycle;
    cycle_t last_cycle;
    int unsigned reset_epoch;
    // First beat and leg count of each group, from the records' leg fields
    int unsigned group_at[$];
    int unsigned group_legs[$];

    // A group starts at every leg a record. The zero beat that ends a burst
    // cut by the kill switch belongs to no group.
    function void split();
      group_at.delete();
      group_legs.delete();
      foreach (beat[i]) begin
        if (abort && i == beat.size() - 1 && beat[i].data == '0) break;
        if (beat[i].rec.leg == 0 || group_at.size() == 0) begin
          group_at.push_back(i);
          group_legs.push_back(1);
        end else begin
          group_legs[group_legs.size()-1]++;
        end
      end
    endfunction

    function int unsigned groups();
      return group_at.size();
    endfunction

    function ord_rec_t leg_rec(int unsigned group, int unsigned leg);
      return beat[group_at[group] + leg].rec;
    endfunction
  endclass

  // What one leg gets from the session model: a full fill, half then the
  // rest, half as final, or a reject
  typedef enum int {
    LEG_FILL,
    LEG_PARTIAL,
    LEG_SHORT,
    LEG_REJECT
  } leg_outcome_e;

  // Legs are reported in the listed order, and the rests of partial fills
  // follow in the opposite order. A pair's group skips leg c.
  typedef struct {
    int unsigned order[NUM_LEGS];
    leg_outcome_e outcome[NUM_LEGS];
  } report_plan_t;

  // Session engine's view of one accepted order leg
  class tb_order_leg;
    order_id_t order_id;
    int unsigned leg;
    inst_id_t inst_id;
    side_e side;
    int unsigned qty;
    int unsigned filled;
    bit done;
  endclass

  // Test-wide shared state
  ut_ref_pkg::ut_ref_model model;
  cycle_t now;
  rpt_t reports_sent[$];
  cycle_t reports_cycle[$];
  int unsigned reset_epoch;
  cycle_t reset_start_cycle;
  cycle_t reset_end_cycle;
  tb_frame frames_scheduled[$];
  tb_frame frames_done[$];
  tb_burst bursts[$];
  int unsigned errors;
  int unsigned warnings;

  // Earliest port cycle at which each message's decisive byte arrived
  cycle_t decisive_cycle[logic [SEQ_W+MSG_IDX_W-1:0]];
  // Latest end of a good copy of each packet
  cycle_t good_end_cycle[seq_t];
  bit message_is_bbo[logic [SEQ_W+MSG_IDX_W-1:0]];
  // Earliest port cycle of each message's first word, and of a good copy's decisive byte
  cycle_t msg_first_cycle[logic [SEQ_W+MSG_IDX_W-1:0]];
  cycle_t good_decisive_cycle[logic [SEQ_W+MSG_IDX_W-1:0]];
  // Port cycle of the last byte of the message's header word, on that copy
  cycle_t good_header_cycle[logic [SEQ_W+MSG_IDX_W-1:0]];
  cycle_t bad_decisive_cycle[logic [SEQ_W+MSG_IDX_W-1:0]];
  // Latest end of a bad copy, and the first word of the good copy above
  cycle_t bad_end_cycle[logic [SEQ_W+MSG_IDX_W-1:0]];
  cycle_t good_start_cycle[logic [SEQ_W+MSG_IDX_W-1:0]];
  // Packets whose only copies are good but which a test made wait in
  // standby behind the replay of the packet before
  bit standby_packet[seq_t];

  // Commits the test made: epoch, cycle of the COMMIT write, cycle BUSY was seen clear
  typedef struct {
    epoch_t epoch;
    cycle_t write_cycle;
    cycle_t done_cycle;
    bit accepted;
  } commit_rec_t;
  commit_rec_t commits[$];

  // Pair sizes per epoch, for the one-epoch check on order quantities
  int unsigned size_a_of[epoch_t][int unsigned];
  int unsigned size_b_of[epoch_t][int unsigned];
  int unsigned size_c_of[epoch_t][int unsigned];
  bit basket_of[epoch_t][int unsigned];
  bit weighted_of[epoch_t][int unsigned];

  // Limits in force as the test committed them
  longint unsigned limit_of[inst_id_t];
  longint unsigned gross_limit;
  // Gross position that a software reload left above the gross limit,
  // which trades may only lower
  longint unsigned gross_reloaded;

  // Latency samples: first group of a message, and later groups of the same message
  int unsigned latency_first[$];
  int unsigned latency_extra[$];
  int unsigned latency_replay[$];
  // Per sample: the group is a basket's, the message follows one whose
  // groups needed more than eight beats, and the decision log shows its
  // decisive field held in the arbiter's skid
  bit latency_first_basket[$];
  bit latency_first_behind[$];
  bit latency_extra_basket[$];
  bit latency_first_weighted[$];
  bit latency_first_skid[$];

  function automatic logic [SEQ_W+MSG_IDX_W-1:0] msg_key(seq_t seq, int unsigned msg_idx);
    return {seq, msg_idx_t'(msg_idx)};
  endfunction

  // A good copy that began while a bad copy of its packet was still
  // arriving waited in standby and was replayed after the bad one failed.
  // One that began after every bad copy had ended was forwarded live, as
  // the frame right behind a bad frame is.
  function automatic bit replayed_copy(logic [SEQ_W+MSG_IDX_W-1:0] key);
    if (standby_packet.exists(key[MSG_IDX_W+:SEQ_W])) return 1;
    if (!bad_decisive_cycle.exists(key) || !good_decisive_cycle.exists(key)) return 0;
    return bad_decisive_cycle[key] <= good_decisive_cycle[key] &&
        bad_end_cycle[key] >= good_start_cycle[key];
  endfunction

  function automatic void fail(string what);
    errors++;
    $error("[%0d] %s", now, what);
  endfunction

  // Positions never exceed limits
  function automatic void check_positions(longint position[inst_id_t]);
    longint unsigned gross = 0;
    foreach (position[id]) begin
      longint unsigned size = position[id] < 0 ? -position[id] : position[id];
      gross += size;
      if (limit_of.exists(id) && size > limit_of[id])
        fail($sformatf("instrument %08x position %0d exceeds its limit %0d", id, position[id],
                       limit_of[id]));
    end
    if (gross > gross_limit && gross > gross_reloaded)
      fail($sformatf("gross position %0d exceeds the gross limit %0d", gross, gross_limit));
    else if (gross > gross_limit)
      gross_reloaded = gross;
  endfunction

  function automatic void clear_run_state();
    frames_done.delete();
    bursts.delete();
    decisive_cycle.delete();
    good_end_cycle.delete();
    message_is_bbo.delete();
    msg_first_cycle.delete();
    good_decisive_cycle.delete();
    good_header_cycle.delete();
    bad_decisive_cycle.delete();
    bad_end_cycle.delete();
    good_start_cycle.delete();
    standby_packet.delete();
    frames_scheduled.delete();
    commits.delete();
    size_a_of.delete();
    size_b_of.delete();
    size_c_of.delete();
    basket_of.delete();
    weighted_of.delete();
    limit_of.delete();
    gross_reloaded = 0;
    reports_sent.delete();
    reports_cycle.delete();
    latency_first.delete();
    latency_extra.delete();
    latency_replay.delete();
    latency_first_basket.delete();
    latency_first_behind.delete();
    latency_extra_basket.delete();
    latency_first_weighted.delete();
    latency_first_skid.delete();
  endfunction

endpackage

// Insert and delete engine of the instrument table. It owns the stash and
// reaches the two way RAMs through requests that are granted only in cycles
// without a lookup. An insert that finds both of its entries taken searches a
// cuckoo path first and then moves entries from the free end backwards, so
// every key stays in at least one place at every cycle boundary. A delete
// that frees a way entry then replays every stashed key as an insert.
module ut_lookup_engine
  import ut_pkg::*;
  import ut_lookup_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Command port
    input  logic       i_cmd_valid,
    input  lk_cmd_t    i_cmd,
    output logic       o_cmd_busy,
    output logic       o_cmd_done,
    output lk_result_e o_cmd_result,

    // Way RAM requests, index 0 is way 0
    input  logic             i_grant,
    output logic       [1:0] o_ram_en,
    output logic       [1:0] o_ram_we,
    output way_index_t [1:0] o_ram_addr,
    output lk_entry_t  [1:0] o_ram_wdata,
    input  lk_entry_t  [1:0] i_ram_rdata,

    // Stash contents for the lookup path
    output logic      [STASH_ENTRIES-1:0] o_stash_valid,
    output lk_entry_t [STASH_ENTRIES-1:0] o_stash
);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_PROBE,
    ST_PROBE_DATA,
    ST_PLACE,
    ST_CHAIN_READ,
    ST_CHAIN_DATA,
    ST_MOVE_READ,
    ST_MOVE_DATA,
    ST_MOVE_WRITE,
    ST_STASH,
    ST_ERASE,
    ST_REPLAY_SCAN,
    ST_REPLAY_NEXT,
    ST_DONE
  } state_e;

  state_e state_r, state_nxt;
  lk_cmd_t cmd_r;
  lk_result_e result_r, result_nxt;
  logic busy_r;
  logic replay_r;
  logic placed;
  logic stash_write;

  // Probe results
  lk_entry_t [1:0] probe_r;
  logic [1:0] probe_hit;
  logic [STASH_ENTRIES-1:0] stash_match;
  logic stash_hit;
  logic stash_full;
  logic [STASH_W-1:0] stash_match_index;
  logic [STASH_W-1:0] stash_free_index;

  // Cuckoo path: entry i sits in way start_way ^ i[0]
  logic start_way_r, start_way_nxt;
  way_index_t [MAX_PATH-1:0] path_r;
  logic [PATH_W-1:0] path_len_r, path_len_nxt;
  logic [PATH_W-1:0] move_r, move_nxt;
  lk_entry_t move_entry_r;
  logic chain_way;
  way_index_t chain_index;
  way_index_t [1:0] key_index;
  // The occupant's slot is not needed until it is moved
  /* verilator lint_off UNUSEDSIGNAL */
  lk_entry_t chain_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic chain_restart;
  inst_id_t hop_key;
  logic hop_way;
  way_index_t hop_index;

  // Erase and replay
  logic erase_way_r, erase_way_nxt;
  logic [STASH_W-1:0] scan_r, scan_nxt;
  logic scan_last;

  // Stash
  logic [STASH_ENTRIES-1:0] stash_valid_r;
  lk_entry_t [STASH_ENTRIES-1:0] stash_r;

  lk_entry_t new_entry;

  assign new_entry = '{valid: 1'b1, key: cmd_r.key, slot: cmd_r.slot};

  // Hashes
  always_comb begin
    for (int w = 0; w < 2; w++) begin
      key_index[w] = lookup_hash(w[0], cmd_r.key);
    end
  end

  // Next path entry: the occupant's entry in the other way
  always_comb begin
    if (state_r == ST_PROBE_DATA) begin
      hop_key = i_ram_rdata[0].key;
      hop_way = 1'b1;
    end else if (chain_restart) begin
      hop_key = probe_r[1].key;
      hop_way = 1'b0;
    end else begin
      hop_key = chain_entry.key;
      hop_way = !chain_way;
    end
    hop_index = hop_way ? lookup_hash(1, hop_key) : lookup_hash(0, hop_key);
  end

  // Stash search
  always_comb begin
    stash_match = '0;
    stash_match_index = '0;
    stash_free_index = '0;
    for (int i = STASH_ENTRIES - 1; i >= 0; i--) begin
      stash_match[i] = stash_valid_r[i] && (stash_r[i].key == cmd_r.key);
      if (stash_match[i]) begin
        stash_match_index = STASH_W'(unsigned'(i));
      end
      if (!stash_valid_r[i]) begin
        stash_free_index = STASH_W'(unsigned'(i));
      end
    end
  end

  assign stash_hit  = |stash_match;
  assign stash_full = &stash_valid_r;

  always_comb begin
    for (int unsigned w = 0; w < 2; w++) begin
      probe_hit[w] = i_ram_rdata[w].valid && (i_ram_rdata[w].key == cmd_r.key);
    end
  end

  // Chain position being read
  assign chain_way = start_way_r ^ path_len_r[0];
  assign chain_index = path_r[path_len_r];
  assign chain_entry = i_ram_rdata[chain_way];
  assign chain_restart = (state_r == ST_CHAIN_DATA) && chain_entry.valid &&
                         (32'(path_len_r) == MAX_PATH - 1) && !start_way_r;

  assign scan_last = (32'(scan_r) == STASH_ENTRIES - 1);

  // The key reaches a way in this cycle
  assign placed = i_grant && (state_r == ST_PLACE || (state_r == ST_MOVE_READ && move_r == '0));
  assign stash_write = (state_r == ST_STASH) && !replay_r && !stash_full;

  // Next state
  always_comb begin
    state_nxt = state_r;
    result_nxt = result_r;
    start_way_nxt = start_way_r;
    path_len_nxt = path_len_r;
    move_nxt = move_r;
    erase_way_nxt = erase_way_r;
    scan_nxt = scan_r;
    o_ram_en = '0;
    o_ram_we = '0;
    o_ram_addr = key_index;
    o_ram_wdata = '{default: '0};

    case (state_r)
      ST_IDLE: begin
        if (i_cmd_valid) begin
          state_nxt = ST_PROBE;
        end
      end

      ST_PROBE: begin
        if ((cmd_r.op == LKC_INSERT) && (32'(cmd_r.slot) >= NUM_INSTRUMENTS)) begin
          result_nxt = LKR_SLOT_RANGE;
          state_nxt  = ST_DONE;
        end else begin
          o_ram_en = 2'b11;
          if (i_grant) begin
            state_nxt = ST_PROBE_DATA;
          end
        end
      end

      ST_PROBE_DATA: begin
        if (cmd_r.op == LKC_INSERT) begin
          // A replayed key is in the stash by definition
          if (!replay_r && ((|probe_hit) || stash_hit)) begin
            result_nxt = LKR_DUPLICATE;
            state_nxt  = ST_DONE;
          end else if (!i_ram_rdata[0].valid || !i_ram_rdata[1].valid) begin
            state_nxt = ST_PLACE;
          end else begin
            start_way_nxt = 1'b0;
            path_len_nxt = PATH_W'(1);
            state_nxt = ST_CHAIN_READ;
          end
        end else begin
          if (|probe_hit) begin
            erase_way_nxt = !probe_hit[0];
            state_nxt = ST_ERASE;
          end else if (stash_hit) begin
            result_nxt = LKR_OK;
            state_nxt  = ST_DONE;
          end else begin
            result_nxt = LKR_ABSENT;
            state_nxt  = ST_DONE;
          end
        end
      end

      // Direct placement in the first free way
      ST_PLACE: begin
        if (!probe_r[0].valid) begin
          o_ram_en[0] = 1'b1;
          o_ram_we[0] = 1'b1;
          o_ram_wdata[0] = new_entry;
        end else begin
          o_ram_en[1] = 1'b1;
          o_ram_we[1] = 1'b1;
          o_ram_wdata[1] = new_entry;
        end
        if (i_grant) begin
          result_nxt = LKR_OK;
          state_nxt  = replay_r ? ST_REPLAY_NEXT : ST_DONE;
        end
      end

      // Path search, one entry read at a time
      ST_CHAIN_READ: begin
        o_ram_en[chain_way]   = 1'b1;
        o_ram_addr[chain_way] = chain_index;
        if (i_grant) begin
          state_nxt = ST_CHAIN_DATA;
        end
      end

      ST_CHAIN_DATA: begin
        if (!chain_entry.valid) begin
          move_nxt  = path_len_r;
          state_nxt = ST_MOVE_READ;
        end else if (32'(path_len_r) == MAX_PATH - 1) begin
          if (!start_way_r) begin
            start_way_nxt = 1'b1;
            path_len_nxt = PATH_W'(1);
            state_nxt = ST_CHAIN_READ;
          end else begin
            state_nxt = ST_STASH;
          end
        end else begin
          path_len_nxt = path_len_r + 1'b1;
          state_nxt = ST_CHAIN_READ;
        end
      end

      // Moves from the free end: read entry m-1, write it to entry m
      ST_MOVE_READ: begin
        if (move_r == '0) begin
          o_ram_en[start_way_r] = 1'b1;
          o_ram_we[start_way_r] = 1'b1;
          o_ram_addr[start_way_r] = path_r[0];
          o_ram_wdata[start_way_r] = new_entry;
          if (i_grant) begin
            result_nxt = LKR_OK;
            state_nxt  = replay_r ? ST_REPLAY_NEXT : ST_DONE;
          end
        end else begin
          o_ram_en[start_way_r^!move_r[0]]   = 1'b1;
          o_ram_addr[start_way_r^!move_r[0]] = path_r[move_r-1'b1];
          if (i_grant) begin
            state_nxt = ST_MOVE_DATA;
          end
        end
      end

      ST_MOVE_DATA: begin
        state_nxt = ST_MOVE_WRITE;
      end

      ST_MOVE_WRITE: begin
        o_ram_en[start_way_r^move_r[0]] = 1'b1;
        o_ram_we[start_way_r^move_r[0]] = 1'b1;
        o_ram_addr[start_way_r^move_r[0]] = path_r[move_r];
        o_ram_wdata[start_way_r^move_r[0]] = move_entry_r;
        if (i_grant) begin
          move_nxt  = move_r - 1'b1;
          state_nxt = ST_MOVE_READ;
        end
      end

      // Both searches failed: a replayed key stays where it is
      ST_STASH: begin
        if (replay_r) begin
          state_nxt = ST_REPLAY_NEXT;
        end else if (stash_full) begin
          result_nxt = LKR_FULL;
          state_nxt  = ST_DONE;
        end else begin
          result_nxt = LKR_OK;
          state_nxt  = ST_DONE;
        end
      end

      // Delete from a way, then offer the freed room to every stashed key
      ST_ERASE: begin
        o_ram_en[erase_way_r] = 1'b1;
        o_ram_we[erase_way_r] = 1'b1;
        if (i_grant) begin
          result_nxt = LKR_OK;
          scan_nxt   = '0;
          state_nxt  = (|stash_valid_r) ? ST_REPLAY_SCAN : ST_DONE;
        end
      end

      ST_REPLAY_SCAN: begin
        if (stash_valid_r[scan_r]) begin
          state_nxt = ST_PROBE;
        end else if (scan_last) begin
          state_nxt = ST_DONE;
        end else begin
          scan_nxt = scan_r + 1'b1;
        end
      end

      ST_REPLAY_NEXT: begin
        if (scan_last) begin
          state_nxt = ST_DONE;
        end else begin
          scan_nxt  = scan_r + 1'b1;
          state_nxt = ST_REPLAY_SCAN;
        end
      end

      ST_DONE: begin
        state_nxt = ST_IDLE;
      end

      default: begin
        state_nxt = ST_IDLE;
      end
    endcase
  end

  // Control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      busy_r <= 1'b0;
      replay_r <= 1'b0;
      result_r <= LKR_OK;
      start_way_r <= 1'b0;
      path_len_r <= '0;
      move_r <= '0;
      erase_way_r <= 1'b0;
      scan_r <= '0;
    end else begin
      state_r <= state_nxt;
      result_r <= result_nxt;
      start_way_r <= start_way_nxt;
      path_len_r <= path_len_nxt;
      move_r <= move_nxt;
      erase_way_r <= erase_way_nxt;
      scan_r <= scan_nxt;
      if (state_r == ST_IDLE && i_cmd_valid) begin
        busy_r <= 1'b1;
      end else if (state_r == ST_DONE) begin
        busy_r <= 1'b0;
      end
      if (state_r == ST_REPLAY_SCAN && stash_valid_r[scan_r]) begin
        replay_r <= 1'b1;
      end else if (state_r == ST_DONE) begin
        replay_r <= 1'b0;
      end
    end
  end

  // Data
  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_cmd_valid) begin
      cmd_r <= i_cmd;
    end else if (state_r == ST_REPLAY_SCAN && stash_valid_r[scan_r]) begin
      cmd_r <= '{op: LKC_INSERT, key: stash_r[scan_r].key, slot: stash_r[scan_r].slot};
    end
    if (state_r == ST_PROBE_DATA) begin
      probe_r <= i_ram_rdata;
    end

    // The first path entry is the key's own entry in the start way
    if (state_r == ST_PROBE_DATA || chain_restart) begin
      path_r[0] <= key_index[start_way_nxt];
      path_r[1] <= hop_index;
    end else if (state_r == ST_CHAIN_DATA && state_nxt == ST_CHAIN_READ) begin
      path_r[path_len_r+1'b1] <= hop_index;
    end
    if (state_r == ST_MOVE_DATA) begin
      move_entry_r <= i_ram_rdata[start_way_r^!move_r[0]];
    end
  end

  // Stash. A replayed key leaves it on the edge that writes its way copy: a
  // lookup before that edge finds it here, one after it finds it in the way.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stash_valid_r <= '0;
    end else begin
      if (stash_write) begin
        stash_valid_r[stash_free_index] <= 1'b1;
      end
      if (state_r == ST_PROBE_DATA && cmd_r.op == LKC_DELETE && !(|probe_hit) && stash_hit) begin
        stash_valid_r[stash_match_index] <= 1'b0;
      end
      if (placed && replay_r) begin
        stash_valid_r[scan_r] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (stash_write) begin
      stash_r[stash_free_index] <= new_entry;
    end
  end

  assign o_cmd_busy = busy_r;
  assign o_cmd_done = (state_r == ST_DONE);
  assign o_cmd_result = result_r;
  assign o_stash_valid = stash_valid_r;
  assign o_stash = stash_r;

`ifndef SYNTHESIS
  a_cmd_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid |-> !busy_r)
  else $error("ut_lookup_engine: command while busy");

  a_busy_until_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r != ST_IDLE) |-> busy_r)
  else $error("ut_lookup_engine: active while not busy");

  a_full_only_with_full_stash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_cmd_done && o_cmd_result == LKR_FULL) |-> stash_full)
  else $error("ut_lookup_engine: insert refused with stash room");

  a_replay_clears_own_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (placed && replay_r) |->
      stash_valid_r[scan_r] && (stash_r[scan_r].key == cmd_r.key))
  else $error("ut_lookup_engine: replay placed a key it did not take from the stash");

  a_path_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(path_len_r) < MAX_PATH)
  else $error("ut_lookup_engine: path too long");
`endif

endmodule

// Instrument lookup: maps the 32-bit ID of every message to a book slot. Both
// ways are read at their hashed index in the ID token's own cycle while the
// stash is compared, and the next cycle compares the way entries and
// registers the result, which is then delayed to LOOKUP_LAT. The command
// engine gets the way RAMs only in cycles without a lookup token.
module ut_inst_lookup
  import ut_pkg::*;
  import ut_lookup_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Message stream; only field tokens' type, field and low data word matter
    /* verilator lint_off UNUSEDSIGNAL */
    input logic     i_tok_valid,
    input msg_tok_t i_tok,
    /* verilator lint_on UNUSEDSIGNAL */

    // Lookup result
    output logic    o_res_valid,
    output lk_res_t o_res,

    // Table commands
    input  logic       i_cmd_valid,
    input  lk_cmd_t    i_cmd,
    output logic       o_cmd_busy,
    output logic       o_cmd_done,
    output lk_result_e o_cmd_result,

    // Status
    output logic o_init_done,
    output logic o_stat_miss
);

  localparam int unsigned CORE_LAT = 2;
  localparam int unsigned DELAY = LOOKUP_LAT - CORE_LAT;

  // Initialisation walk
  logic init_done_r;
  way_index_t walk_r;

  // Way RAM ports
  logic lookup_now;
  inst_id_t tok_key;
  logic [1:0] ram_en;
  logic [1:0] ram_we;
  way_index_t [1:0] ram_addr;
  lk_entry_t [1:0] ram_wdata;
  lk_entry_t [1:0] ram_rdata;

  // Engine requests
  logic grant;
  logic [1:0] eng_en;
  logic [1:0] eng_we;
  way_index_t [1:0] eng_addr;
  lk_entry_t [1:0] eng_wdata;
  logic [STASH_ENTRIES-1:0] stash_valid;
  lk_entry_t [STASH_ENTRIES-1:0] stash;

  // Compare stage
  logic cmp_valid_r;
  logic cmp_live_r;
  inst_id_t cmp_key_r;
  logic cmp_stash_hit_r;
  slot_t cmp_stash_slot_r;
  logic stash_hit;
  slot_t stash_slot;
  logic [1:0] way_hit;
  logic res_valid_r;
  lk_res_t res_r;

  assign lookup_now = i_tok_valid && (i_tok.kind == TOK_FIELD) && (i_tok.field == FLD_INST) &&
                      (i_tok.mtype != MSG_HEARTBEAT);
  assign tok_key = i_tok.data[INST_ID_W-1:0];
  assign grant = init_done_r && !lookup_now;

  // Walk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      walk_r <= '0;
    end else if (!init_done_r) begin
      walk_r <= walk_r + 1'b1;
      if (walk_r == way_index_t'(WAY_DEPTH - 1)) begin
        init_done_r <= 1'b1;
      end
    end
  end

  // Port selection: walk, then lookup, then engine
  always_comb begin
    for (int w = 0; w < 2; w++) begin
      if (!init_done_r) begin
        ram_en[w] = 1'b1;
        ram_we[w] = 1'b1;
        ram_addr[w] = walk_r;
        ram_wdata[w] = '0;
      end else if (lookup_now) begin
        ram_en[w] = 1'b1;
        ram_we[w] = 1'b0;
        ram_addr[w] = lookup_hash(w[0], tok_key);
        ram_wdata[w] = '0;
      end else begin
        ram_en[w] = eng_en[w];
        ram_we[w] = eng_we[w];
        ram_addr[w] = eng_addr[w];
        ram_wdata[w] = eng_wdata[w];
      end
    end
  end

  for (genvar w = 0; w < 2; w++) begin : g_way
    ut_ram_1p #(
        .DEPTH(WAY_DEPTH),
        .WIDTH(ENTRY_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (ram_en[w]),
        .i_we   (ram_we[w]),
        .i_addr (ram_addr[w]),
        .i_wdata(ram_wdata[w]),
        .o_rdata(ram_rdata[w])
    );
  end

  ut_lookup_engine u_engine (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cmd_valid  (i_cmd_valid),
      .i_cmd        (i_cmd),
      .o_cmd_busy   (o_cmd_busy),
      .o_cmd_done   (o_cmd_done),
      .o_cmd_result (o_cmd_result),
      .i_grant      (grant),
      .o_ram_en     (eng_en),
      .o_ram_we     (eng_we),
      .o_ram_addr   (eng_addr),
      .o_ram_wdata  (eng_wdata),
      .i_ram_rdata  (ram_rdata),
      .o_stash_valid(stash_valid),
      .o_stash      (stash)
  );

  // Stash compare in the token's cycle, on the same state as the RAM read
  always_comb begin
    stash_hit  = 1'b0;
    stash_slot = '0;
    for (int i = STASH_ENTRIES - 1; i >= 0; i--) begin
      if (stash_valid[i] && (stash[i].key == tok_key)) begin
        stash_hit  = 1'b1;
        stash_slot = stash[i].slot;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmp_valid_r <= 1'b0;
    end else begin
      cmp_valid_r <= lookup_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (lookup_now) begin
      cmp_live_r <= init_done_r;
      cmp_key_r <= tok_key;
      cmp_stash_hit_r <= stash_hit;
      cmp_stash_slot_r <= stash_slot;
    end
  end

  // Way compare
  always_comb begin
    for (int unsigned w = 0; w < 2; w++) begin
      way_hit[w] = ram_rdata[w].valid && (ram_rdata[w].key == cmp_key_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_valid_r <= 1'b0;
    end else begin
      res_valid_r <= cmp_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmp_valid_r) begin
      res_r.hit <= cmp_live_r && ((|way_hit) || cmp_stash_hit_r);
      if (way_hit[0]) begin
        res_r.slot <= ram_rdata[0].slot;
      end else if (way_hit[1]) begin
        res_r.slot <= ram_rdata[1].slot;
      end else begin
        res_r.slot <= cmp_stash_slot_r;
      end
    end
  end

  // Delay to LOOKUP_LAT
  if (DELAY == 0) begin : g_no_delay
    assign o_res_valid = res_valid_r;
    assign o_res = res_r;
  end else begin : g_delay
    logic [DELAY-1:0] valid_pipe_r;
    lk_res_t [DELAY-1:0] res_pipe_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_pipe_r <= '0;
      end else begin
        valid_pipe_r[0] <= res_valid_r;
        for (int unsigned i = 1; i < DELAY; i++) begin
          valid_pipe_r[i] <= valid_pipe_r[i-1];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      res_pipe_r[0] <= res_r;
      for (int unsigned i = 1; i < DELAY; i++) begin
        res_pipe_r[i] <= res_pipe_r[i-1];
      end
    end

    assign o_res_valid = valid_pipe_r[DELAY-1];
    assign o_res = res_pipe_r[DELAY-1];
  end

  assign o_init_done = init_done_r;
  assign o_stat_miss = o_res_valid && !o_res.hit;

`ifndef SYNTHESIS
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lookup_now |-> ##LOOKUP_LAT o_res_valid)
  else $error("ut_inst_lookup: result missing");

  a_result_only_for_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_res_valid |-> $past(
      lookup_now, LOOKUP_LAT
  ))
  else $error("ut_inst_lookup: result without lookup");

  a_engine_never_with_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lookup_now |-> !grant)
  else $error("ut_inst_lookup: engine granted in a lookup cycle");

  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd_done |-> o_cmd_busy)
  else $error("ut_inst_lookup: done while not busy");
`endif

endmodule

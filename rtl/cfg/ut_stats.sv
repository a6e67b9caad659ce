// Statistics counters. Every event bit, the lost-packet count and every
// per-line drop reason has its own 64-bit counter in flops, since all of them
// can move in one cycle. Events and the clear pass one register stage before
// the counters, so a clear still drops exactly the events of its own cycle.
// Each counter counts in two 32-bit halves, and a flag registered a count
// earlier says that the lower half is all ones, so the upper half steps in the
// same cycle without a 64-bit carry chain. Reads are registered: the index in
// one cycle, the value in the next.
module ut_stats
  import ut_pkg::*;
  import ut_reg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input stat_vec_t       i_stat,
    input logic            i_lost_valid,
    input seq_t            i_lost_count,
    input logic      [1:0] i_drop_valid,
    input drop_e     [1:0] i_drop_reason,
    input logic            i_clear,

    input  logic [CNT_IDX_W-1:0] i_rd_index,
    output logic [         63:0] o_rd_data
);

  localparam int unsigned NUM_LINES = 2;

  logic [31:0] stat_low_r[ST_COUNT];
  logic [31:0] stat_high_r[ST_COUNT];
  logic stat_ones_r[ST_COUNT];
  logic [31:0] lost_low_r;
  logic [31:0] lost_low_seen_r;
  logic [31:0] lost_high_r;
  logic [31:0] lost_high_add_r;
  logic lost_carry_r;
  logic [31:0] drop_low_r[NUM_LINES][NUM_DROP_REASONS];
  logic [31:0] drop_high_r[NUM_LINES][NUM_DROP_REASONS];
  logic drop_ones_r[NUM_LINES][NUM_DROP_REASONS];
  logic [63:0] rd_data_r;

  stat_vec_t stat_r;
  logic lost_valid_r;
  seq_t lost_count_r;
  logic [NUM_LINES-1:0] drop_valid_r;
  drop_e [NUM_LINES-1:0] drop_reason_r;
  logic clear_r;

  // Input stage, which keeps the wide adders off the units' event logic
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_r <= '0;
      lost_valid_r <= 1'b0;
      drop_valid_r <= '0;
      clear_r <= 1'b0;
    end else begin
      stat_r <= i_stat;
      lost_valid_r <= i_lost_valid;
      drop_valid_r <= i_drop_valid;
      clear_r <= i_clear;
    end
  end

  always_ff @(posedge i_clk) begin
    lost_count_r  <= i_lost_count;
    drop_reason_r <= i_drop_reason;
  end

  // Event counters
  always_ff @(posedge i_clk) begin
    foreach (stat_low_r[n]) begin
      if (!i_rst_n || clear_r) begin
        stat_low_r[n]  <= '0;
        stat_high_r[n] <= '0;
        stat_ones_r[n] <= 1'b0;
      end else if (stat_r[n]) begin
        stat_low_r[n]  <= stat_low_r[n] + 32'd1;
        stat_high_r[n] <= stat_high_r[n] + 32'(stat_ones_r[n]);
        stat_ones_r[n] <= stat_low_r[n] == 32'hFFFF_FFFE;
      end
    end
  end

  // Lost packets, summed as two 32-bit halves. The upper half takes the
  // carry a cycle later, so reads see a copy of the lower half delayed to
  // match and the two halves always count the same events.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear_r) begin
      lost_low_r <= '0;
      lost_low_seen_r <= '0;
      lost_high_r <= '0;
      lost_high_add_r <= '0;
      lost_carry_r <= 1'b0;
    end else begin
      if (lost_valid_r) begin
        {lost_carry_r, lost_low_r} <= 33'(lost_low_r) + 33'(lost_count_r[31:0]);
        lost_high_add_r <= lost_count_r[63:32];
      end else begin
        lost_carry_r <= 1'b0;
        lost_high_add_r <= '0;
      end
      lost_low_seen_r <= lost_low_r;
      lost_high_r <= lost_high_r + lost_high_add_r + 32'(lost_carry_r);
    end
  end

  // Header drops, built like the event counters
  always_ff @(posedge i_clk) begin
    foreach (drop_low_r[l, r]) begin
      if (!i_rst_n || clear_r) begin
        drop_low_r[l][r]  <= '0;
        drop_high_r[l][r] <= '0;
        drop_ones_r[l][r] <= 1'b0;
      end else if (drop_valid_r[l] && (drop_reason_r[l] == drop_e'(r))) begin
        drop_low_r[l][r]  <= drop_low_r[l][r] + 32'd1;
        drop_high_r[l][r] <= drop_high_r[l][r] + 32'(drop_ones_r[l][r]);
        drop_ones_r[l][r] <= drop_low_r[l][r] == 32'hFFFF_FFFE;
      end
    end
  end

  // Read port
  always_ff @(posedge i_clk) begin
    if (i_rd_index[6]) begin
      rd_data_r <= {
        drop_high_r[i_rd_index[4]][i_rd_index[3:0]], drop_low_r[i_rd_index[4]][i_rd_index[3:0]]
      };
    end else if (i_rd_index == CNT_IDX_W'(CNT_LOST)) begin
      rd_data_r <= {lost_high_r, lost_low_seen_r};
    end else if (32'(i_rd_index[5:0]) < ST_COUNT) begin
      rd_data_r <= {stat_high_r[i_rd_index[5:0]], stat_low_r[i_rd_index[5:0]]};
    end else begin
      rd_data_r <= '0;
    end
  end

  assign o_rd_data = rd_data_r;

`ifndef SYNTHESIS
  for (genvar n = 0; n < ST_COUNT; n++) begin : g_stat_flag
    a_ones_flag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        stat_ones_r[n] == (stat_low_r[n] == 32'hFFFF_FFFF));
  end

  for (genvar l = 0; l < NUM_LINES; l++) begin : g_drop_line
    for (genvar r = 0; r < NUM_DROP_REASONS; r++) begin : g_drop_flag
      a_ones_flag :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          drop_ones_r[l][r] == (drop_low_r[l][r] == 32'hFFFF_FFFF));
    end
  end

  a_drop_reason_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drop_valid[0] |-> !$isunknown(
      i_drop_reason[0]
  ));
`endif

endmodule

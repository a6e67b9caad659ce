// Count per tag of the entries that hold it, and the set of held tags. Up to
// NUM_ADD entries come and NUM_REMOVE leave each cycle, in any mix of tags.
module ut_tag_hold #(
    parameter  int unsigned TAG_W      = 7,
    parameter  int unsigned NUM_ADD    = 1,
    parameter  int unsigned NUM_REMOVE = 1,
    parameter  int unsigned COUNT_W    = 3,
    localparam int unsigned NUM_TAGS   = 2 ** TAG_W
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [   NUM_ADD-1:0]            i_add,
    input logic [   NUM_ADD-1:0][TAG_W-1:0] i_add_tag,
    input logic [NUM_REMOVE-1:0]            i_remove,
    input logic [NUM_REMOVE-1:0][TAG_W-1:0] i_remove_tag,

    output logic [NUM_TAGS-1:0] o_held
);

  localparam int unsigned SUM_W = COUNT_W + 2;

  logic [NUM_TAGS-1:0][COUNT_W-1:0] count_r;
  logic [NUM_TAGS-1:0][COUNT_W-1:0] count_nxt;
  logic [NUM_TAGS-1:0][  SUM_W-1:0] sum;
  logic [NUM_TAGS-1:0]              held_r;

  always_comb begin
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      sum[t] = SUM_W'(count_r[t]);
      for (int unsigned a = 0; a < NUM_ADD; a++) begin
        sum[t] = sum[t] + SUM_W'(i_add[a] && i_add_tag[a] == TAG_W'(t));
      end
      for (int unsigned r = 0; r < NUM_REMOVE; r++) begin
        sum[t] = sum[t] - SUM_W'(i_remove[r] && i_remove_tag[r] == TAG_W'(t));
      end
      count_nxt[t] = sum[t][COUNT_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      held_r  <= '0;
    end else begin
      count_r <= count_nxt;
      for (int unsigned t = 0; t < NUM_TAGS; t++) begin
        held_r[t] <= count_nxt[t] != '0;
      end
    end
  end

  assign o_held = held_r;

`ifndef SYNTHESIS
  logic [NUM_TAGS-1:0] out_of_range;

  always_comb begin
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      out_of_range[t] = sum[t] >= SUM_W'(2 ** COUNT_W);
    end
  end

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_of_range == '0)
  else $error("ut_tag_hold: a tag count left its range");
`endif

endmodule

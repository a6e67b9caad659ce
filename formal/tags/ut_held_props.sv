// A held-tag set against the tags of the entries that hold it
module ut_held_props
  import ut_pkg::*;
#(
    parameter int unsigned NUM_ENTRIES = 4,
    parameter int unsigned COUNT_W     = 3,
    parameter bit          COUNTED     = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Held set, and the per-tag counts behind it. With COUNTED clear the
    // proof's count lemma is left to the harness.
    input msg_tag_vec_t                                 i_held,
    input logic         [NUM_MSG_TAGS-1:0][COUNT_W-1:0] i_count,

    // Every place an entry can be, and the tag of the entry there
    input logic     [NUM_ENTRIES-1:0] i_valid,
    input msg_tag_t [NUM_ENTRIES-1:0] i_tag,

    // Tag the proof looks at
    input msg_tag_t i_watch
);

  localparam int unsigned SUM_W = $clog2(NUM_ENTRIES + 1);

`ifdef FORMAL
  // Entries of the watched tag, and their number where the counts are
  // checked here
  logic [NUM_ENTRIES-1:0] match;
  logic [SUM_W-1:0] watched;

  always_comb begin
    watched = '0;
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      match[e] = i_valid[e] && (i_tag[e] == i_watch);
      if (COUNTED) watched = watched + SUM_W'(match[e]);
    end
  end

  logic ok_held;
  logic ok_count;

  assign ok_held  = i_held[i_watch] == (match != '0);
  assign ok_count = !COUNTED || (32'(i_count[i_watch]) == 32'(watched));

  t_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_held);

  // Lemma
  k_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_count);
`else
  // Entries of every tag
  int unsigned errors = 0;
  int unsigned count[NUM_MSG_TAGS];
  msg_tag_vec_t present;
  logic counts_match;

  always_comb begin
    for (int unsigned t = 0; t < NUM_MSG_TAGS; t++) begin
      count[t] = 0;
    end
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      if (i_valid[e]) count[i_tag[e]]++;
    end
    counts_match = 1'b1;
    for (int unsigned t = 0; t < NUM_MSG_TAGS; t++) begin
      present[t] = (count[t] != 0);
      if (COUNTED && (32'(i_count[t]) != count[t])) counts_match = 1'b0;
    end
  end

  t_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_held == present)
  else begin
    errors++;
    $error("ut_held_props: held %h, entries hold %h", i_held, present);
  end

  k_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) counts_match)
  else begin
    errors++;
    $error("ut_held_props: a tag count differs from its entries");
  end
`endif

endmodule

// Picks the lowest entry with a release due, and which of its two release
// records to take (record 0 first) with that record's leg count, by a tree
// of two-way picks whose depth grows with the log of the entry count.
module ut_fsm_release_pick
  import ut_pkg::*;
(
    input  logic  [NUM_PAIRS-1:0] i_due0,
    input  logic  [NUM_PAIRS-1:0] i_due1,
    input  logic  [NUM_PAIRS-1:0] i_basket0,
    input  logic  [NUM_PAIRS-1:0] i_basket1,
    output logic                  o_valid,
    output pair_t                 o_pair,
    output logic                  o_par,
    output logic                  o_basket
);

  logic [NUM_PAIRS-1:0] pick_valid[PAIR_W+1];
  logic [NUM_PAIRS-1:0] pick_par[PAIR_W+1];
  logic [NUM_PAIRS-1:0] pick_basket[PAIR_W+1];
  pair_t pick_pair[PAIR_W+1][NUM_PAIRS];

  always_comb begin
    pick_valid = '{default: '0};
    pick_par = '{default: '0};
    pick_basket = '{default: '0};
    pick_pair = '{default: '0};
    for (int i = 0; i < NUM_PAIRS; i++) begin
      pick_valid[0][i] = i_due0[i] || i_due1[i];
      pick_par[0][i] = !i_due0[i];
      pick_basket[0][i] = i_due0[i] ? i_basket0[i] : i_basket1[i];
    end
    for (int level = 1; level <= PAIR_W; level++) begin
      for (int i = 0; i < (NUM_PAIRS >> level); i++) begin
        pick_valid[level][i] = pick_valid[level-1][2*i] || pick_valid[level-1][2*i+1];
        if (pick_valid[level-1][2*i]) begin
          pick_par[level][i] = pick_par[level-1][2*i];
          pick_basket[level][i] = pick_basket[level-1][2*i];
          pick_pair[level][i] = pick_pair[level-1][2*i];
        end else begin
          pick_par[level][i] = pick_par[level-1][2*i+1];
          pick_basket[level][i] = pick_basket[level-1][2*i+1];
          pick_pair[level][i] = pick_pair[level-1][2*i+1];
          pick_pair[level][i][level-1] = 1'b1;
        end
      end
    end
  end

  assign o_valid = pick_valid[PAIR_W][0];
  assign o_pair = pick_pair[PAIR_W][0];
  assign o_par = pick_par[PAIR_W][0];
  assign o_basket = pick_basket[PAIR_W][0];

`ifndef SYNTHESIS
  always_comb begin
    if (o_valid) begin
      a_pick_is_due :
      assert (o_par ? i_due1[o_pair] : i_due0[o_pair])
      else $error("ut_fsm_release_pick: picked a record with no release due");
      a_pick_basket :
      assert (o_basket == (o_par ? i_basket1[o_pair] : i_basket0[o_pair]))
      else $error("ut_fsm_release_pick: leg count of another record");
    end
  end
`endif

endmodule

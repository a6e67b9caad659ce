// Stage 1 of the estimator: the entry's state record as the update finds it
// (from the RAM or the youngest older update in flight), with the
// generation applied and the update's quote and mid stored in every leg of
// its mask. It also decides whether the update is a sample, seeds the
// entry, and finds the entry warm.
module ut_est_merge
  import ut_pkg::*;
  import ut_est_pkg::*;
(
    input  pair_ctl_t                    i_ram_ctl,
    input  pair_ctl_t  [FWD_MAX:FWD_MIN] i_fwd_ctl,
    input  logic       [     DIST_W-1:0] i_distance,
    input  gen_t                         i_gen,
    input  logic                         i_basket,
    input  logic       [     WARM_W-1:0] i_warm_len,
    input  leg_mask_t                    i_leg_mask,
    input  leg_quote_t                   i_quote,
    input  wmid_t                        i_mid,
    output pair_ctl_t                    o_ctl,
    output logic                         o_sample,
    output logic                         o_seeding,
    output logic                         o_warm
);

  pair_ctl_t src_ctl;
  pair_ctl_t prior_ctl;
  pair_ctl_t post_ctl;
  leg_mask_t store_mask;
  logic sample;
  logic seeding;

  // Leg c is stored only in a basket, so a stray mask bit of a pair is
  // dropped. Only leg a keeps its mid, because the spread takes the other
  // legs through their stored hedge products.
  always_comb begin
    src_ctl = i_ram_ctl;
    for (int unsigned dd = FWD_MIN; dd <= FWD_MAX; dd++) begin
      if (i_distance == DIST_W'(dd)) begin
        src_ctl = i_fwd_ctl[dd];
      end
    end

    prior_ctl = src_ctl;
    if (src_ctl.gen != i_gen) begin
      for (int unsigned leg = 0; leg < NUM_LEGS; leg++) begin
        prior_ctl.leg[leg].valid = 1'b0;
      end
      prior_ctl.seeded = 1'b0;
    end
    prior_ctl.gen = i_gen;

    store_mask = i_leg_mask;
    store_mask[LEG_C] = store_mask[LEG_C] && i_basket;
    post_ctl = prior_ctl;
    for (int unsigned leg = 0; leg < NUM_LEGS; leg++) begin
      if (store_mask[leg]) begin
        post_ctl.leg[leg] = '{valid: 1'b1, quote: i_quote};
      end
    end
    if (store_mask[LEG_A]) begin
      post_ctl.mid_a = i_mid;
    end
    sample = post_ctl.leg[LEG_A].valid && post_ctl.leg[LEG_B].valid &&
        (post_ctl.leg[LEG_C].valid || !i_basket);
    seeding = sample && !prior_ctl.seeded;
    post_ctl.seeded = prior_ctl.seeded || sample;
    if (seeding) begin
      post_ctl.w = '0;
    end else if (sample && (prior_ctl.w != W_MAX)) begin
      post_ctl.w = prior_ctl.w + 1'b1;
    end
  end

  assign o_ctl = post_ctl;
  assign o_sample = sample;
  assign o_seeding = seeding;
  assign o_warm = prior_ctl.seeded && (prior_ctl.w >= i_warm_len);

endmodule

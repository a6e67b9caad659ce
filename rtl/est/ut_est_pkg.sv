// Estimator widths, pipeline stages and the pair-state record
package ut_est_pkg;
  import ut_pkg::*;

  // Arithmetic widths, as the estimator arithmetic specifies them
  parameter int unsigned S_FRAC = 12;
  // A hedge product keeps the width of the plain mid's product, because
  // rounding off the mid's fraction bits takes it back to that range
  parameter int unsigned PROD_W = BETA_W + MID_W;
  parameter int unsigned S_W = 50;
  parameter int unsigned MU_W = 62;
  parameter int unsigned VAR_W = 54;
  parameter int unsigned E_W = 63;
  parameter int unsigned D_W = 28;
  parameter int unsigned D2_W = 54;
  parameter int unsigned RHS_W = 62;
  parameter int unsigned SEED_SHIFT = 16;
  parameter int unsigned RHS_SHIFT = 8;
  parameter int unsigned RHS_VAR_W = VAR_W - RHS_SHIFT;
  parameter logic [WARM_W-1:0] W_MAX = '1;

  // Pipeline stages, counted in cycles from the one that accepts the update
  parameter int unsigned ST_CTL = 1;
  parameter int unsigned ST_MID = 2;
  parameter int unsigned ST_SPREAD = 3;
  parameter int unsigned ST_DEV = 4;
  parameter int unsigned ST_MEAN = 5;
  parameter int unsigned MULT_STAGES = 2;
  parameter int unsigned ST_VAR = ST_MEAN + MULT_STAGES;
  parameter int unsigned ST_OUT = ST_VAR + 1;

  // The FSM's and risk's tables are read a cycle before the signal leaves,
  // so their data reach the FSM with it
  parameter int unsigned ST_READ = ST_OUT - 1;

  // Skid buffer, one entry for each credit the book holds
  parameter int unsigned SKID_DEPTH = PUPD_CREDITS;
  parameter int unsigned SKID_PTR_W = (SKID_DEPTH > 1) ? $clog2(SKID_DEPTH) : 1;
  parameter int unsigned SKID_CNT_W = $clog2(SKID_DEPTH + 1);

  // The state is written from the output stage, so an update up to that
  // many cycles ahead has not reached the RAM when a younger one reads it
  parameter int unsigned FWD_MAX = ST_OUT;
  parameter int unsigned FWD_MIN = 3;
  parameter int unsigned DIST_W = $clog2(FWD_MAX + 1);

  // Last stage at which each forwarded field is still held
  parameter int unsigned CTL_LAST = ST_CTL + FWD_MAX;
  parameter int unsigned PROD_LAST = ST_SPREAD + FWD_MAX;
  parameter int unsigned MU_LAST = ST_DEV + FWD_MAX;
  parameter int unsigned VAR_LAST = ST_MEAN + FWD_MAX;

  // Pair-state RAM: two slots a pair
  parameter int unsigned STATE_DEPTH = 2 * NUM_PAIRS;
  parameter int unsigned STATE_AW = $clog2(STATE_DEPTH);

  typedef struct packed {
    logic valid;
    leg_quote_t quote;
  } leg_state_t;

  // Leg a's mid is kept beside the quotes, because a weighted mid cannot be
  // formed again from the quote alone
  typedef struct packed {
    leg_state_t [NUM_LEGS-1:0] leg;
    wmid_t mid_a;
    logic seeded;
    logic [WARM_W-1:0] w;
    gen_t gen;
  } pair_ctl_t;

  typedef struct packed {
    pair_ctl_t ctl;
    logic signed [PROD_W-1:0] prod_b;
    logic signed [PROD_W-1:0] prod_c;
    logic signed [MU_W-1:0] mu;
    logic [VAR_W-1:0] variance;
  } pair_state_t;

  parameter int unsigned STATE_W = $bits(pair_state_t);

endpackage

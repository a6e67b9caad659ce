// Estimator arithmetic, bit for bit

function automatic longint ref_sext(longint value, int unsigned width);
  return (value <<< (64 - width)) >>> (64 - width);
endfunction

function automatic longint unsigned ref_zext(longint unsigned value, int unsigned width);
  return (value << (64 - width)) >> (64 - width);
endfunction

function automatic ref_est_cfg_t ref_est_cfg(ref_pair_cfg_t cfg);
  ref_est_cfg_t est;
  est.basket = cfg.basket;
  est.beta = int'(ref_sext(longint'(cfg.beta), BETA_W));
  est.beta_c = cfg.basket ? int'(ref_sext(longint'(cfg.beta_c), BETA_W)) : 0;
  est.k = cfg.k;
  est.theta_in2 = (cfg.theta_in & 32'hff) * (cfg.theta_in & 32'hff);
  est.theta_out2 = (cfg.theta_out & 32'hff) * (cfg.theta_out & 32'hff);
  est.seed_var = ref_zext(cfg.seed_var, SEED_VAR_W);
  est.warm_len = cfg.warm_len & 32'hffff;
  return est;
endfunction

function automatic void ref_est_clear(ref ref_est_state_t state);
  state.valid_a = 1'b0;
  state.valid_b = 1'b0;
  state.valid_c = 1'b0;
  state.seeded = 1'b0;
endfunction

// Nearest integer to 2^24 / (2 i + 1), the reciprocal table's entry i
function automatic longint ref_recip(int unsigned index);
  longint odd = 2 * longint'(index) + 1;
  return ((64'sd1 <<< (2 * EST_FRAC + 1)) + odd) / (2 * odd);
endfunction

// Weight u of a BBO in units of 2^-12, from its two quantities
function automatic int ref_weight(longint unsigned bid_qty, longint unsigned ask_qty);
  longint sum = longint'(ref_zext(bid_qty, BBO_QTY_W) + ref_zext(ask_qty, BBO_QTY_W));
  longint diff = longint'(ref_zext(bid_qty, BBO_QTY_W)) - longint'(ref_zext(ask_qty, BBO_QTY_W));
  longint unsigned both = ref_zext(bid_qty | ask_qty, BBO_QTY_W);
  int lead = 0;
  int shift;
  longint sum_norm;
  longint diff_norm;
  longint product;
  longint weight;

  // Leading one and normalization
  for (int bit_index = 0; bit_index < BBO_QTY_W; bit_index++) if (both[bit_index]) lead = bit_index;
  shift = lead - EST_FRAC;
  if (shift >= 0) begin
    sum_norm = sum >>> shift;
    diff_norm = diff >>> shift;
  end else begin
    sum_norm = sum <<< -shift;
    diff_norm = diff <<< -shift;
  end

  // Reciprocal, product and rounding
  product = diff_norm * ref_recip(int'(sum_norm >>> 3));
  weight = (product + (64'sd1 <<< 13)) >>> 14;
  if (weight > WEIGHT_ONE) weight = WEIGHT_ONE;
  if (weight < -WEIGHT_ONE) weight = -WEIGHT_ONE;
  return int'(weight);
endfunction

// Mid of a plain entry, in units of 2^-12 half tick
function automatic longint ref_plain_mid(int bid, int ask);
  return (longint'(bid) + longint'(ask)) <<< MID_FRAC;
endfunction

// Size-weighted mid m_w, exact, in units of 2^-12 half tick
function automatic longint ref_wmid(int bid, int ask, longint unsigned bid_qty,
                                    longint unsigned ask_qty);
  longint spread = longint'(ask) - longint'(bid);
  return ref_sext(ref_plain_mid(bid, ask) + spread * ref_weight(bid_qty, ask_qty), WMID_W);
endfunction

// Mid of the entry's own kind
function automatic longint ref_entry_mid(bit weighted, int bid, int ask, longint unsigned bid_qty,
                                         longint unsigned ask_qty);
  return weighted ? ref_wmid(bid, ask, bid_qty, ask_qty) : ref_plain_mid(bid, ask);
endfunction

// r(x) = (x + 2^11) >>> 12
function automatic longint ref_round_frac(longint value);
  return (value + (64'sd1 <<< (EST_FRAC - 1))) >>> EST_FRAC;
endfunction

function automatic longint ref_spread(longint mid_a, longint mid_b, int beta, longint mid_c = 0,
                                      int beta_c = 0);
  return ref_sext(mid_a - ref_round_frac(longint'(beta) * mid_b) -
                  ref_round_frac(longint'(beta_c) * mid_c), S_W);
endfunction

function automatic ref_est_out_t ref_est_out_none();
  ref_est_out_t out;
  out.sampled = 1'b0;
  out.seeding = 1'b0;
  out.warm = 1'b0;
  out.s = 0;
  out.e = 0;
  out.d = 0;
  out.d2 = 0;
  out.rhs_in = 0;
  out.rhs_out = 0;
  out.sig = SIG_NONE;
  return out;
endfunction

// One pair update: store the mid (units of 2^-12 half tick) in every leg of
// the mask, then sample when every leg of the entry is valid
function automatic ref_est_out_t ref_est_update(ref ref_est_state_t state, input ref_est_cfg_t cfg,
                                                input leg_mask_t legs, input longint mid,
                                                input bit tradable);
  ref_est_out_t out;
  longint diff;

  out = ref_est_out_none();

  // Leg store
  if (legs[0]) begin
    state.mid_a = ref_sext(mid, WMID_W);
    state.valid_a = 1'b1;
  end
  if (legs[1]) begin
    state.mid_b = ref_sext(mid, WMID_W);
    state.valid_b = 1'b1;
  end
  if (legs[2] && cfg.basket) begin
    state.mid_c = ref_sext(mid, WMID_W);
    state.valid_c = 1'b1;
  end
  if (!(state.valid_a && state.valid_b && (state.valid_c || !cfg.basket))) return out;

  out.sampled = 1'b1;
  out.s = ref_spread(state.mid_a, state.mid_b, cfg.beta, state.mid_c, cfg.beta_c);

  // Seeding sample
  if (!state.seeded) begin
    out.seeding = 1'b1;
    state.mu = ref_sext(out.s <<< EST_FRAC, MU_W);
    state.v = ref_zext(cfg.seed_var << 16, V_W);
    state.w = 0;
    state.seeded = 1'b1;
    return out;
  end

  // Deviation and thresholds from the prior state
  out.e = ref_sext((out.s <<< EST_FRAC) - state.mu, E_W);
  out.d = out.e >>> EST_FRAC;
  if (out.d > D_MAX) out.d = D_MAX;
  if (out.d < -D_MAX) out.d = -D_MAX;
  out.d2 = longint'(out.d * out.d);
  out.rhs_in = ref_zext(longint'(cfg.theta_in2) * (state.v >> 8), RHS_W);
  out.rhs_out = ref_zext(longint'(cfg.theta_out2) * (state.v >> 8), RHS_W);
  out.warm = state.w >= cfg.warm_len;

  // Comparators
  if (out.warm && tradable) begin
    if (out.d != 0 && out.d2 >= out.rhs_in) out.sig = (out.d < 0) ? SIG_ENTER_LONG : SIG_ENTER_SHORT;
    else if (out.d2 < out.rhs_out) out.sig = SIG_EXIT;
  end

  // State update
  state.mu = ref_sext(state.mu + (out.e >>> cfg.k), MU_W);
  diff = ref_sext(longint'(out.d2) - longint'(state.v), V_W + 1);
  state.v = ref_zext(longint'(state.v) + (diff >>> cfg.k), V_W);
  if (state.w < W_MAX) state.w = state.w + 1;
  return out;
endfunction

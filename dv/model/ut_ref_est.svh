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

function automatic longint ref_spread(longint mid_a, longint mid_b, int beta, longint mid_c = 0,
                                      int beta_c = 0);
  return ref_sext((mid_a <<< EST_FRAC) - longint'(beta) * mid_b - longint'(beta_c) * mid_c, S_W);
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

// One pair update: store the mid in every leg of the mask, then sample when
// every leg of the entry is valid
function automatic ref_est_out_t ref_est_update(ref ref_est_state_t state, input ref_est_cfg_t cfg,
                                                input leg_mask_t legs, input longint mid,
                                                input bit tradable);
  ref_est_out_t out;
  longint diff;

  out = ref_est_out_none();

  // Leg store
  if (legs[0]) begin
    state.mid_a = ref_sext(mid, MID_W);
    state.valid_a = 1'b1;
  end
  if (legs[1]) begin
    state.mid_b = ref_sext(mid, MID_W);
    state.valid_b = 1'b1;
  end
  if (legs[2] && cfg.basket) begin
    state.mid_c = ref_sext(mid, MID_W);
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

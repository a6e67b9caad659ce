// Weight and weighted mid of a BBO, written from the estimator's arithmetic
package wmid_ref_pkg;
  import ut_pkg::*;

  // Nearest integer to 2^24 / (2i + 1), computed, never tabulated
  function automatic longint recip(longint i);
    longint num = longint'(1) << 24;
    longint den = 2 * i + 1;
    return (2 * num + den) / (2 * den);
  endfunction

  function automatic int lead_one(longint unsigned x);
    for (int b = BBO_QTY_W - 1; b >= 0; b--) begin
      if (x[b]) return b;
    end
    return -1;
  endfunction

  // u before the clamp of the last step
  function automatic longint weight_raw(bbo_qty_t bid_qty, bbo_qty_t ask_qty);
    longint sum = longint'(bid_qty) + longint'(ask_qty);
    longint diff = longint'(bid_qty) - longint'(ask_qty);
    int shift = lead_one(longint'(bid_qty | ask_qty)) - 12;
    longint sum_n;
    longint diff_n;
    longint index;
    if (shift >= 0) begin
      sum_n  = sum >> shift;
      diff_n = diff >>> shift;
    end else begin
      sum_n  = sum << -shift;
      diff_n = diff << -shift;
    end
    // The steps bound these; a reference outside them is itself broken
    if (sum_n < 4096 || sum_n >= 16384 || diff_n < -16384 || diff_n >= 16384) begin
      $fatal(1, "weight reference: Sn %0d Dn %0d out of range for %0d %0d", sum_n, diff_n,
             bid_qty, ask_qty);
    end
    index = sum_n >> 3;
    return (diff_n * recip(index) + (longint'(1) << 13)) >>> 14;
  endfunction

  function automatic weight_t weight(bbo_qty_t bid_qty, bbo_qty_t ask_qty);
    longint raw = weight_raw(bid_qty, ask_qty);
    if (raw > 4096) raw = 4096;
    if (raw < -4096) raw = -4096;
    return weight_t'(raw);
  endfunction

  function automatic longint wmid(price_t bid, price_t ask, weight_t u);
    longint sum = longint'(bid) + longint'(ask);
    longint spread = longint'(ask) - longint'(bid);
    return (sum <<< MID_FRAC) + spread * longint'(u);
  endfunction

  // Leg mid of a pair update from its two vectors
  function automatic wmid_t vec_sum(wmid_t [1:0] vec);
    return wmid_t'(vec[0] + vec[1]);
  endfunction
endpackage

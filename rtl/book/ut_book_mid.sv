// Mid vectors of a pair update. A weighted mid is ((bid + ask) << 12) +
// (ask - bid) * u, left as two vectors whose sum modulo 2^45 is the mid. We
// take u in radix-4 digits and keep each row of (ask - bid) as a row of ask
// and a row of bid. The ask can come from the input port late in the cycle,
// so the bid rows are summed on their own and only the ask rows, ask << 12
// and that sum go through the carry-save tree. A plain mid is bid << 12 and
// ask << 12 as they are.
module ut_book_mid
  import ut_pkg::*;
(
    input price_t  i_bid,
    input price_t  i_ask,
    input weight_t i_weight,
    input logic    i_weighted,

    output wmid_t [1:0] o_mid_vec
);

  localparam int unsigned DIGITS = WEIGHT_W / 2;
  localparam int unsigned TREE_IN = DIGITS + 2;

  typedef logic [WMID_W-1:0] vec_t;

  // Booth digits of u, each -2 to 2
  logic [DIGITS-1:0] digit_one;
  logic [DIGITS-1:0] digit_two;
  logic [DIGITS-1:0] digit_neg;
  logic [DIGITS-1:0] digit_pos;

  vec_t bid_wide;
  vec_t ask_wide;
  vec_t bid_part;
  vec_t [TREE_IN-1:0] tree_in;
  vec_t [5:0] level_1;
  vec_t [3:0] level_2;
  vec_t [2:0] level_3;
  vec_t [1:0] level_4;

  function automatic vec_t [1:0] compress(vec_t a, vec_t b, vec_t c);
    vec_t [1:0] result;
    result[0] = a ^ b ^ c;
    result[1] = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  always_comb begin
    for (int unsigned j = 0; j < DIGITS; j++) begin
      logic [2:0] triple;
      triple[2] = i_weight[2*j+1];
      triple[1] = i_weight[2*j];
      triple[0] = (j == 0) ? 1'b0 : i_weight[2*j-1];
      digit_one[j] = triple[1] ^ triple[0];
      digit_two[j] = (triple == 3'b100) || (triple == 3'b011);
      digit_neg[j] = triple[2] && !(triple[1] && triple[0]);
      digit_pos[j] = !triple[2] && (triple[1] || triple[0]);
    end
  end

  assign bid_wide = vec_t'(WMID_W'(i_bid));
  assign ask_wide = vec_t'(WMID_W'(i_ask));

  // Bid part: bid << 12 and the rows -d * bid, with the +1 of every
  // inverted row on either side. A digit inverts exactly one of its two
  // rows, so one carry-in bit per digit covers both.
  always_comb begin
    bid_part = bid_wide << MID_FRAC;
    for (int unsigned j = 0; j < DIGITS; j++) begin
      vec_t multiple;
      multiple = digit_one[j] ? bid_wide : (digit_two[j] ? (bid_wide << 1) : '0);
      bid_part = bid_part + ((digit_pos[j] ? ~multiple : multiple) << (2 * j));
      bid_part = bid_part + (vec_t'(digit_pos[j] || digit_neg[j]) << (2 * j));
    end
  end

  // Ask rows d * ask, inverted for a negative digit
  always_comb begin
    for (int unsigned j = 0; j < DIGITS; j++) begin
      vec_t multiple;
      multiple   = digit_one[j] ? ask_wide : (digit_two[j] ? (ask_wide << 1) : '0);
      tree_in[j] = (digit_neg[j] ? ~multiple : multiple) << (2 * j);
    end
    tree_in[DIGITS]   = ask_wide << MID_FRAC;
    tree_in[DIGITS+1] = bid_part;
  end

  // Carry-save tree, nine rows to two
  assign level_1[1:0] = compress(tree_in[0], tree_in[1], tree_in[2]);
  assign level_1[3:2] = compress(tree_in[3], tree_in[4], tree_in[5]);
  assign level_1[5:4] = compress(tree_in[6], tree_in[7], tree_in[8]);
  assign level_2[1:0] = compress(level_1[0], level_1[1], level_1[2]);
  assign level_2[3:2] = compress(level_1[3], level_1[4], level_1[5]);
  assign level_3[1:0] = compress(level_2[0], level_2[1], level_2[2]);
  assign level_3[2] = level_2[3];
  assign level_4 = compress(level_3[0], level_3[1], level_3[2]);

  always_comb begin
    if (i_weighted) begin
      o_mid_vec[0] = wmid_t'(level_4[0]);
      o_mid_vec[1] = wmid_t'(level_4[1]);
    end else begin
      o_mid_vec[0] = wmid_t'(i_bid) <<< MID_FRAC;
      o_mid_vec[1] = wmid_t'(i_ask) <<< MID_FRAC;
    end
  end

endmodule

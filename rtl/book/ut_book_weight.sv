// Weight u = (bq - aq) / (bq + aq) of a BBO, in units of 2^-12, as the
// estimator specification gives it step by step. Stage 1 forms the sum and
// difference while the leading one of bq | aq is found beside the add, and
// shifts both so that the sum has its leading one at bit 12 or 13. Stage 2
// multiplies the difference by the table's reciprocal of the sum, rounds and
// saturates. Two register stages, no reset.
module ut_book_weight
  import ut_pkg::*;
  import ut_book_recip_pkg::*;
(
    input logic i_clk,

    input bbo_qty_t i_bid_qty,
    input bbo_qty_t i_ask_qty,

    output weight_t o_weight
);

  localparam int unsigned SUM_W = BBO_QTY_W + 1;
  localparam int unsigned POSITION_W = $clog2(BBO_QTY_W);
  localparam int unsigned NORM_POSITION = 12;
  localparam int unsigned WIDE_W = SUM_W + NORM_POSITION;
  localparam int unsigned NORM_SUM_W = NORM_POSITION + 2;
  localparam int unsigned NORM_DIFF_W = NORM_POSITION + 3;
  localparam int unsigned INDEX_DROP = NORM_SUM_W - RECIP_INDEX_W;
  localparam int unsigned PRODUCT_W = NORM_DIFF_W + RECIP_W + 1;
  localparam int unsigned ROUND_SHIFT = 14;
  localparam int unsigned ROUNDED_W = PRODUCT_W - ROUND_SHIFT;
  localparam int signed WEIGHT_ONE = 1 << WEIGHT_FRAC;

  // Stage 1
  logic [SUM_W-1:0] sum;
  logic signed [SUM_W-1:0] diff;
  logic [POSITION_W-1:0] position;
  logic [WIDE_W-1:0] wide_sum;
  logic signed [WIDE_W-1:0] wide_diff;
  logic [RECIP_INDEX_W-1:0] index_nxt;
  logic signed [NORM_DIFF_W-1:0] norm_diff_nxt;
  logic [RECIP_INDEX_W-1:0] index_r;
  logic signed [NORM_DIFF_W-1:0] norm_diff_r;

  // Stage 2
  logic [RECIP_W-1:0] recip_value;
  logic signed [PRODUCT_W-1:0] product;
  logic signed [ROUNDED_W-1:0] rounded;
  weight_t weight_nxt;
  weight_t weight_r;

  // Sum and difference
  assign sum  = SUM_W'(i_bid_qty) + SUM_W'(i_ask_qty);
  assign diff = $signed(SUM_W'(i_bid_qty)) - $signed(SUM_W'(i_ask_qty));

  // Leading one of either quantity
  always_comb begin
    position = '0;
    for (int unsigned b = 0; b < BBO_QTY_W; b++) begin
      if (i_bid_qty[b] || i_ask_qty[b]) begin
        position = POSITION_W'(b);
      end
    end
  end

  // Shifting left by 12 and then right by the position is exact where the
  // spec shifts left and floors where it shifts right, as the spec does
  assign wide_sum = {sum, NORM_POSITION'(0)} >> position;
  assign wide_diff = $signed({diff, NORM_POSITION'(0)}) >>> position;
  assign index_nxt = wide_sum[INDEX_DROP+:RECIP_INDEX_W];
  assign norm_diff_nxt = wide_diff[NORM_DIFF_W-1:0];

  always_ff @(posedge i_clk) begin
    index_r <= index_nxt;
    norm_diff_r <= norm_diff_nxt;
  end

  // Reciprocal, product and rounding
  assign recip_value = recip(index_r);
  assign product = PRODUCT_W'(norm_diff_r) * $signed({1'b0, recip_value});
  assign rounded = ROUNDED_W'((product + (PRODUCT_W'(1) <<< (ROUND_SHIFT - 1))) >>> ROUND_SHIFT);

  // Saturation, reached only by books more lopsided than about 2048 to 1
  always_comb begin
    if (rounded > ROUNDED_W'(WEIGHT_ONE)) begin
      weight_nxt = WEIGHT_W'(WEIGHT_ONE);
    end else if (rounded < -ROUNDED_W'(WEIGHT_ONE)) begin
      weight_nxt = -WEIGHT_W'(WEIGHT_ONE);
    end else begin
      weight_nxt = WEIGHT_W'(rounded);
    end
  end

  always_ff @(posedge i_clk) begin
    weight_r <= weight_nxt;
  end

  assign o_weight = weight_r;

`ifndef SYNTHESIS
  // Without a reset the registers start from any value, so the range of the
  // output is checked from the first clock edge on
  a_weight_in_range :
  assert property (@(posedge i_clk) ##1 ((o_weight >= -WEIGHT_W'(WEIGHT_ONE)) &&
                                          (o_weight <= WEIGHT_W'(WEIGHT_ONE))))
  else $error("ut_book_weight: weight outside [-4096, 4096]");

  a_sum_normalized :
  assert property (@(posedge i_clk) ((i_bid_qty | i_ask_qty) != '0) |->
      ((wide_sum >> NORM_SUM_W) == '0) && wide_sum[NORM_SUM_W-1 -: 2] != 2'b00)
  else $error("ut_book_weight: normalized sum outside [2^12, 2^14)");

  // Bits above the normalized difference, all copies of its sign
  logic signed [WIDE_W-1:0] diff_above;
  assign diff_above = wide_diff >>> (NORM_DIFF_W - 1);

  a_diff_normalized :
  assert property (@(posedge i_clk) ((i_bid_qty | i_ask_qty) != '0) |->
      ((diff_above == '0) || (diff_above == '1)))
  else $error("ut_book_weight: normalized difference outside [-2^14, 2^14)");

  a_recip_in_table :
  assert property (@(posedge i_clk) (index_r >= RECIP_INDEX_W'(512)) |->
      (recip_value >= RECIP_W'(4097)) && (recip_value <= RECIP_W'(16368)))
  else $error("ut_book_weight: reciprocal outside the table's range");
`endif

endmodule

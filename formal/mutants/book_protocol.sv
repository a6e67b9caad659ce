// Book fed only with streams in which every BBO ask price follows an ID
// token after reset
module book_protocol
  import ut_pkg::*;
  import ut_book_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic     i_tok_valid,
    input msg_tok_t i_tok,
    input logic     i_lk_valid,
    input lk_res_t  i_lk,

    output logic     o_leg_rd_en,
    output pair_t    o_leg_rd_pair,
    input  leg_cfg_t i_leg_rd_data,
    output logic     o_leg_commit,

    output logic  o_est_rd_en,
    output pair_t o_est_rd_pair,
    output logic  o_est_commit,
    output logic  o_cmp_rd_en,
    output pair_t o_cmp_rd_pair,
    output logic  o_cmp_commit,

    input  logic  i_fo_wr_valid,
    input  slot_t i_fo_wr_slot,
    input  lane_t i_fo_wr_lane,
    input  pair_t i_fo_wr_pair,
    input  logic  i_fo_wr_enable,
    output logic  o_fo_wr_done,

    input  logic       i_bk_rd_valid,
    input  slot_t      i_bk_rd_slot,
    output logic       o_bk_rd_done,
    output book_view_t o_bk_rd_data,

    output logic  o_pupd_valid,
    input  logic  i_pupd_credit,
    output pupd_t o_pupd,

    output stage_ev_t o_ev_ingress,
    output stage_ev_t o_ev_lookup,
    output stage_ev_t o_ev_field,
    output stage_ev_t o_ev_book,
    output stage_ev_t o_ev_fanout,

    input msg_tag_vec_t i_tag_held,

    output logic       o_init_done,
    output logic [1:0] o_stat
);

  logic ask_token;
  logic id_token;
  logic id_seen_r = 1'b0;
  logic tok_valid;

  // Drop an ask price that no ID token has preceded since reset
  assign ask_token = (i_tok.kind == TOK_FIELD) && (i_tok.mtype == MSG_BBO) &&
                     (i_tok.field == FLD_BBO_ASK_PX);
  assign id_token = i_tok_valid && (i_tok.kind == TOK_FIELD) && (i_tok.field == FLD_INST) &&
                    (i_tok.mtype != MSG_HEARTBEAT);
  assign tok_valid = i_tok_valid && !(ask_token && !id_seen_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) id_seen_r <= 1'b0;
    else if (id_token) id_seen_r <= 1'b1;
  end

  ut_book u_book (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tok_valid   (tok_valid),
      .i_tok         (i_tok),
      .i_lk_valid    (i_lk_valid),
      .i_lk          (i_lk),
      .o_leg_rd_en   (o_leg_rd_en),
      .o_leg_rd_pair (o_leg_rd_pair),
      .i_leg_rd_data (i_leg_rd_data),
      .o_leg_commit  (o_leg_commit),
      .o_est_rd_en   (o_est_rd_en),
      .o_est_rd_pair (o_est_rd_pair),
      .o_est_commit  (o_est_commit),
      .o_cmp_rd_en   (o_cmp_rd_en),
      .o_cmp_rd_pair (o_cmp_rd_pair),
      .o_cmp_commit  (o_cmp_commit),
      .i_fo_wr_valid (i_fo_wr_valid),
      .i_fo_wr_slot  (i_fo_wr_slot),
      .i_fo_wr_lane  (i_fo_wr_lane),
      .i_fo_wr_pair  (i_fo_wr_pair),
      .i_fo_wr_enable(i_fo_wr_enable),
      .o_fo_wr_done  (o_fo_wr_done),
      .i_bk_rd_valid (i_bk_rd_valid),
      .i_bk_rd_slot  (i_bk_rd_slot),
      .o_bk_rd_done  (o_bk_rd_done),
      .o_bk_rd_data  (o_bk_rd_data),
      .o_pupd_valid  (o_pupd_valid),
      .i_pupd_credit (i_pupd_credit),
      .o_pupd        (o_pupd),
      .o_ev_ingress  (o_ev_ingress),
      .o_ev_lookup   (o_ev_lookup),
      .o_ev_field    (o_ev_field),
      .o_ev_book     (o_ev_book),
      .o_ev_fanout   (o_ev_fanout),
      .i_tag_held    (i_tag_held),
      .o_init_done   (o_init_done),
      .o_stat        (o_stat)
  );

endmodule

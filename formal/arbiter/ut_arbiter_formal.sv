// Formal harness of the feed arbiter at small sizes. Both lines are free
// apart from the parser's order (header, words, verdict), so any sequences,
// skew, duplicates, bad verdicts and resets are explored.
module ut_arbiter_formal
  import ut_pkg::*;
  import ut_arb_pkg::*;
#(
    parameter int unsigned RING_WORDS = 4,
    parameter int unsigned MAX_FRAME_WORDS = 3,
    parameter int unsigned DESC_DEPTH = 2,
    parameter int unsigned TIME_W = 4,
    parameter int unsigned SEQ_SPACE = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Free line events
    input logic          [1:0] i_hdr_valid,
    input pkt_hdr_t      [1:0] i_hdr,
    input logic          [1:0] i_field_valid,
    input line_field_t   [1:0] i_field,
    input logic          [1:0] i_vrd_valid,
    input line_verdict_t [1:0] i_vrd,

    // Free configuration
    input logic   [GAP_W-1:0] i_gap_window,
    input logic               i_commit_req,
    input epoch_t             i_commit_epoch
);

  localparam int unsigned WORDS_W = $clog2(MAX_FRAME_WORDS + 1);

  // Reset in the first cycle
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // Parser order per line
  logic [1:0] open_r;
  line_frame_id_t [1:0] fid_r;
  logic [1:0][WORDS_W-1:0] words_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r  <= '0;
      fid_r   <= '0;
      words_r <= '0;
    end else begin
      for (int l = 0; l < 2; l++) begin
        if (i_hdr_valid[l]) begin
          open_r[l]  <= 1'b1;
          fid_r[l]   <= i_hdr[l].frame_id;
          words_r[l] <= '0;
        end else if (i_vrd_valid[l]) begin
          open_r[l] <= 1'b0;
        end else if (i_field_valid[l]) begin
          words_r[l] <= words_r[l] + 1'b1;
        end
      end
    end
  end

  // Words and verdicts carry their frame's ID, as the parser tags them
  line_field_t   [1:0] field;
  line_verdict_t [1:0] vrd;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      field[l] = i_field[l];
      field[l].frame_id = fid_r[l];
      vrd[l] = i_vrd[l];
      vrd[l].frame_id = fid_r[l];
    end
  end

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
    if (!i_rst_n) begin
      assume ((i_hdr_valid == '0) && (i_field_valid == '0) && (i_vrd_valid == '0));
    end
    for (int l = 0; l < 2; l++) begin
      assume (!(i_hdr_valid[l] && i_field_valid[l]));
      assume (!(i_hdr_valid[l] && i_vrd_valid[l]));
      assume (!(i_field_valid[l] && i_vrd_valid[l]));
      assume (!(i_hdr_valid[l] && open_r[l]));
      assume (!((i_field_valid[l] || i_vrd_valid[l]) && !open_r[l]));
      assume (!(i_field_valid[l] && (32'(words_r[l]) >= MAX_FRAME_WORDS)));
      assume (i_hdr[l].seq < SEQ_SPACE);
      assume (i_vrd[l].verdict <= VRD_RESET);
    end
  end

  // Arbiter
  logic commit_ack;
  logic tok_valid;
  msg_tok_t tok;
  logic lost_valid;
  seq_t lost_count;
  logic [7:0] stat;

  ut_feed_arbiter #(
      .RING_WORDS     (RING_WORDS),
      .MAX_FRAME_WORDS(MAX_FRAME_WORDS),
      .DESC_DEPTH     (DESC_DEPTH),
      .TIME_W         (TIME_W)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_hdr_valid   (i_hdr_valid),
      .i_hdr         (i_hdr),
      .i_field_valid (i_field_valid),
      .i_field       (field),
      .i_vrd_valid   (i_vrd_valid),
      .i_vrd         (vrd),
      .i_gap_window  (i_gap_window),
      .i_commit_req  (i_commit_req),
      .i_commit_epoch(i_commit_epoch),
      .o_commit_ack  (commit_ack),
      .o_tok_valid   (tok_valid),
      .o_tok         (tok),
      .o_lost_valid  (lost_valid),
      .o_lost_count  (lost_count),
      .o_stat        (stat)
  );

  // Properties. The arbiter's local enums are out of reach here, so states
  // are compared by their encodings (FWD_LIVE 1, FWD_REPLAY 2, RP_BODY 1).
  ut_arbiter_props #(
      .SEQ_SPACE(SEQ_SPACE)
  ) u_props (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_commit_req(i_commit_req),
      .i_commit_ack(commit_ack),
      .i_tok_valid(tok_valid),
      .i_tok(tok),
      .i_lost_valid(lost_valid),
      .i_lost_count(lost_count),
      .i_live_due(u_dut.live_tok),
      .i_field_due(u_dut.rd_inflight_r && !u_dut.rp_bad_now),
      .i_withdraw_due(u_dut.rp_bad_now && (u_dut.rp_phase_r == 1'b1)),
      .i_exp_known(u_dut.exp_known_r),
      .i_exp(u_dut.exp_r),
      .i_loss_pending(u_dut.loss_pending_r),
      .i_loss_count(u_dut.loss_count),
      .i_pkt_open((u_dut.fwd_r == 2'd1) || ((u_dut.fwd_r == 2'd2) && (u_dut.rp_phase_r == 1'b1))),
      .i_frame_count(u_dut.fid_cnt_r),
      .i_frame_current(u_dut.cur_fid_r),
      .i_msg_open(u_dut.msg_open_r),
      .i_ack_given(u_dut.ack_given_r),
      .i_good_replay((u_dut.fwd_r == 2'd2) && u_dut.head_good[u_dut.fwd_line_r]),
      .i_skid_valid(u_dut.skid_valid_r),
      .i_skid_tok(u_dut.skid_tok_r)
  );

  // Lemmas on the environment: frames open and close with the parser's order
  for (genvar l = 0; l < 2; l++) begin : g_env_lemmas
    e_tail_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(!u_dut.buf_empty[l] && (u_dut.tail_seq[l] >= SEQ_SPACE)));

    e_capture_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(u_dut.g_line[l].u_standby.cap_active_r && !open_r[l]));

    e_live_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !((u_dut.fwd_r == 2'd1) && (u_dut.fwd_line_r == l[0]) &&
          (!open_r[l] || u_dut.g_line[l].u_standby.cap_active_r)));
  end

`ifdef COVER
  // Reachability of the events the proofs are about
  logic loss_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loss_seen_r <= 1'b0;
    end else if (tok_valid && (tok.kind == TOK_LOSS)) begin
      loss_seen_r <= 1'b1;
    end
  end

  c_good_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      tok_valid && (tok.kind == TOK_FRAME_END) && (tok.data[3:0] == VRD_GOOD));

  c_withdrawn :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) stat[3]);

  c_replayed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) stat[4]);

  c_duplicate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) stat[1]);

  c_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) stat[2]);

  c_gap_filled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) stat[6]);

  c_expired :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) stat[7]);

  c_commit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) commit_ack);

  c_good_after_loss :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      loss_seen_r && tok_valid && (tok.kind == TOK_FRAME_END) && (tok.data[3:0] == VRD_GOOD));
`endif

endmodule

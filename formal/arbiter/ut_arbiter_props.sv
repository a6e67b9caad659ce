// Ordering, framing and commit properties of the arbiter's message stream,
// wired to ut_feed_arbiter's ports and to a few of its internal signals.
// The formal build (FORMAL defined) states each property as one clocked
// expression over the monitors below, and the simulator runs the same
// properties as concurrent SVA.
module ut_arbiter_props
  import ut_pkg::*;
#(
    parameter int unsigned SEQ_SPACE = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Commit handshake
    input logic i_commit_req,
    input logic i_commit_ack,

    // Message stream
    input logic     i_tok_valid,
    input msg_tok_t i_tok,
    input logic     i_lost_valid,
    input seq_t     i_lost_count,

    // Token sources that cannot wait for the slot
    input logic i_live_due,
    input logic i_field_due,
    input logic i_withdraw_due,

    // Forwarder state, for the lemmas that make the proofs inductive
    input logic i_exp_known,
    input seq_t i_exp,
    input logic i_loss_pending,
    input seq_t i_loss_count,
    input logic i_pkt_open,
    input frame_id_t i_frame_count,
    input frame_id_t i_frame_current,
    input logic i_msg_open,
    input logic i_ack_given,
    input logic i_good_replay,

    // Token held back by a commit, leaving in the next cycle
    input logic     i_skid_valid,
    input msg_tok_t i_skid_tok
);

  localparam int unsigned SEQ_INDEX_W = $clog2(SEQ_SPACE);

  // Stream decode
  logic tok_start;
  logic tok_end;
  logic tok_field;
  logic tok_commit;
  logic tok_loss;
  logic good_end;

  assign tok_start = i_tok_valid && (i_tok.kind == TOK_FRAME_START);
  assign tok_end = i_tok_valid && (i_tok.kind == TOK_FRAME_END);
  assign tok_field = i_tok_valid && (i_tok.kind == TOK_FIELD);
  assign tok_commit = i_tok_valid && (i_tok.kind == TOK_COMMIT);
  assign tok_loss = i_tok_valid && (i_tok.kind == TOK_LOSS);
  assign good_end = tok_end && (i_tok.data[3:0] == VRD_GOOD);

  // Stream monitors
  logic in_pkt_r;
  seq_t pkt_seq_r;
  logic started_r;
  frame_id_t last_fid_r;
  logic have_good_r;
  seq_t last_good_r;
  seq_t lost_since_r;
  logic [SEQ_SPACE-1:0] forwarded_r;
  logic msg_open_r;
  logic req_seen_r;
  logic commit_given_r;

  // Sequences forwarded good stay inside the tracked space
  logic [SEQ_INDEX_W-1:0] pkt_index;
  logic seq_tracked;

  assign pkt_index   = pkt_seq_r[SEQ_INDEX_W-1:0];
  assign seq_tracked = (pkt_seq_r < SEQ_SPACE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_pkt_r <= 1'b0;
      pkt_seq_r <= '0;
      started_r <= 1'b0;
      last_fid_r <= '0;
      have_good_r <= 1'b0;
      last_good_r <= '0;
      lost_since_r <= '0;
      forwarded_r <= '0;
      msg_open_r <= 1'b0;
      req_seen_r <= 1'b0;
      commit_given_r <= 1'b0;
    end else begin
      if (tok_start) begin
        in_pkt_r   <= 1'b1;
        pkt_seq_r  <= i_tok.data;
        started_r  <= 1'b1;
        last_fid_r <= i_tok.frame_id;
      end else if (tok_end) begin
        in_pkt_r <= 1'b0;
      end

      if (good_end) begin
        have_good_r <= 1'b1;
        last_good_r <= pkt_seq_r;
        lost_since_r <= '0;
        forwarded_r[pkt_index] <= 1'b1;
      end else if (tok_loss) begin
        lost_since_r <= lost_since_r + i_tok.data;
      end

      if (tok_field) begin
        msg_open_r <= !i_tok.last;
      end else if (tok_start || tok_end) begin
        msg_open_r <= 1'b0;
      end

      // The token leaves one cycle after the arbiter saw the request
      req_seen_r <= i_commit_req;
      if (!i_commit_req) begin
        commit_given_r <= 1'b0;
      end else if (tok_commit) begin
        commit_given_r <= 1'b1;
      end
    end
  end

  // Monitor state once the token now on the output is taken into account
  logic now_in_pkt;
  seq_t now_pkt_seq;
  logic now_have_good;
  seq_t now_last_good;
  seq_t now_lost;
  seq_t now_pending;

  assign now_in_pkt = tok_start || (in_pkt_r && !tok_end);
  assign now_pkt_seq = tok_start ? i_tok.data : pkt_seq_r;
  assign now_have_good = good_end || have_good_r;
  assign now_last_good = good_end ? pkt_seq_r : last_good_r;
  assign now_lost = good_end ? '0 : (tok_loss ? lost_since_r + i_tok.data : lost_since_r);
  assign now_pending = i_loss_pending ? i_loss_count : '0;

  logic now_started;
  frame_id_t now_last_fid;

  assign now_started  = tok_start || started_r;
  assign now_last_fid = tok_start ? i_tok.frame_id : last_fid_r;

  logic now_msg_open;
  logic now_given;

  assign now_msg_open = tok_field ? !i_tok.last : (!(tok_start || tok_end) && msg_open_r);
  assign now_given = req_seen_r && (tok_commit || commit_given_r);

  // The same once the token in the skid has left too
  logic skid_start;
  logic skid_end;
  logic skid_good_end;
  logic ahead_in_pkt;
  seq_t ahead_pkt_seq;
  logic ahead_have_good;
  seq_t ahead_last_good;
  seq_t ahead_lost;
  logic ahead_started;
  frame_id_t ahead_last_fid;

  assign skid_start = i_skid_valid && (i_skid_tok.kind == TOK_FRAME_START);
  assign skid_end = i_skid_valid && (i_skid_tok.kind == TOK_FRAME_END);
  assign skid_good_end = skid_end && (i_skid_tok.data[3:0] == VRD_GOOD);
  assign ahead_in_pkt = skid_start || (now_in_pkt && !skid_end);
  assign ahead_pkt_seq = skid_start ? i_skid_tok.data : now_pkt_seq;
  assign ahead_have_good = skid_good_end || now_have_good;
  assign ahead_last_good = skid_good_end ? now_pkt_seq : now_last_good;
  assign ahead_lost = skid_good_end ? '0 : now_lost;
  assign ahead_started = skid_start || now_started;
  assign ahead_last_fid = skid_start ? i_skid_tok.frame_id : now_last_fid;

`ifdef FORMAL
  // One-expression forms for the proof
  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((({i_live_due, i_field_due, i_withdraw_due}) &
        ({i_live_due, i_field_due, i_withdraw_due} - 3'd1)) == 3'd0));

  a_start_outside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(tok_start && in_pkt_r));

  a_end_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(tok_end && !in_pkt_r));

  a_field_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(tok_field && !in_pkt_r));

  a_frame_id_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((tok_field || tok_end) && (i_tok.frame_id != last_fid_r)));

  a_frame_id_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(tok_start && started_r && (i_tok.frame_id != frame_id_t'(last_fid_r + 1'b1))));

  a_good_tracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(good_end && !seq_tracked));

  a_good_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(good_end && forwarded_r[pkt_index]));

  a_good_increasing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(good_end && have_good_r && (pkt_seq_r <= last_good_r)));

  a_good_accounted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(good_end && have_good_r && (pkt_seq_r != last_good_r + 1'b1 + lost_since_r)));

  a_loss_outside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(tok_loss && (in_pkt_r || (i_tok.data == '0))));

  a_loss_reported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_lost_valid == tok_loss) && !(i_lost_valid && (i_lost_count != i_tok.data)));

  a_commit_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(tok_commit && msg_open_r));

  a_commit_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(tok_commit && (!req_seen_r || commit_given_r)));

  a_commit_acked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_commit_ack == tok_commit));
  // Lemmas
  h_open_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ahead_in_pkt == i_pkt_open));

  h_open_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(ahead_in_pkt && (!i_exp_known || (ahead_pkt_seq != i_exp) || (ahead_pkt_seq >= SEQ_SPACE))));

  h_expected_accounted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(ahead_have_good && (!i_exp_known ||
        (i_exp != ahead_last_good + 1'b1 + ahead_lost + now_pending))));

  h_expected_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_exp_known && (i_exp > SEQ_SPACE)));

  h_skid_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_skid_valid && (i_skid_tok.kind != TOK_FIELD) && !skid_start && !skid_end));

  h_first_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_exp_known && !ahead_have_good && (!i_good_replay || i_loss_pending)));

  h_commit_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_msg_open == now_msg_open) && (i_ack_given == now_given) &&
      !(commit_given_r && !req_seen_r));

  h_frame_ids :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ahead_started ? ((i_frame_count == frame_id_t'(ahead_last_fid + 1'b1)) &&
                     (i_frame_current == ahead_last_fid)) :
                    ((i_frame_count == '0) && (i_frame_current == '0) && !ahead_in_pkt));

  h_loss_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_loss_pending && (!ahead_have_good || (i_loss_count == '0) || (i_loss_count >= SEQ_SPACE))));

  h_forwarded_below :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      have_good_r ? ((last_good_r < SEQ_SPACE) && (lost_since_r <= SEQ_SPACE) &&
                     ((forwarded_r >> (last_good_r + 1'b1)) == '0)) :
                    ((forwarded_r == '0) && (lost_since_r == '0)));
`else
  // Failures are counted for the testbench summary
  int unsigned errors = 0;

  // Concurrent forms for the simulator
  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_live_due, i_field_due, i_withdraw_due}
  ))
  else begin
    errors++;
    $error("ut_arbiter_props: two tokens due in one cycle");
  end

  a_start_outside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tok_start |=> !tok_start until_with tok_end)
  else begin
    errors++;
    $error("ut_arbiter_props: frame start before the previous frame end");
  end

  a_start_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tok_start |-> !in_pkt_r)
  else begin
    errors++;
    $error("ut_arbiter_props: frame start inside a packet");
  end

  a_end_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tok_end |-> in_pkt_r)
  else begin
    errors++;
    $error("ut_arbiter_props: frame end outside a packet");
  end

  a_end_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tok_end |=> !(tok_end || tok_field) until_with tok_start)
  else begin
    errors++;
    $error("ut_arbiter_props: second frame end or a field after a frame end");
  end

  a_field_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tok_field |-> in_pkt_r)
  else begin
    errors++;
    $error("ut_arbiter_props: field outside a packet");
  end

  a_frame_id_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (tok_field || tok_end) |-> (i_tok.frame_id == last_fid_r))
  else begin
    errors++;
    $error("ut_arbiter_props: token of another frame ID inside a packet");
  end

  a_frame_id_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (tok_start && started_r) |-> (i_tok.frame_id == frame_id_t'(last_fid_r + 1'b1)))
  else begin
    errors++;
    $error("ut_arbiter_props: frame ID did not count up");
  end

  a_good_tracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) good_end |-> seq_tracked)
  else begin
    errors++;
    $error("ut_arbiter_props: sequence %0d outside the tracked space", pkt_seq_r);
  end

  a_good_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) good_end |-> !forwarded_r[pkt_index])
  else begin
    errors++;
    $error("ut_arbiter_props: sequence %0d forwarded good twice", pkt_seq_r);
  end

  a_good_increasing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (good_end && have_good_r) |-> (pkt_seq_r > last_good_r))
  else begin
    errors++;
    $error("ut_arbiter_props: sequence %0d forwarded good after %0d", pkt_seq_r, last_good_r);
  end

  a_good_accounted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (good_end && have_good_r) |-> (pkt_seq_r == last_good_r + 1'b1 + lost_since_r))
  else begin
    errors++;
    $error("ut_arbiter_props: sequence %0d after %0d with %0d declared lost", pkt_seq_r,
           last_good_r, lost_since_r);
  end

  a_loss_outside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tok_loss |-> (!in_pkt_r && (i_tok.data != '0)))
  else begin
    errors++;
    $error("ut_arbiter_props: loss inside a packet or of nothing");
  end

  a_loss_reported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_lost_valid == tok_loss) and (i_lost_valid |-> (i_lost_count == i_tok.data)))
  else begin
    errors++;
    $error("ut_arbiter_props: lost count does not match its token");
  end

  a_commit_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tok_commit |-> !msg_open_r)
  else begin
    errors++;
    $error("ut_arbiter_props: commit inside a message");
  end

  a_commit_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tok_commit |-> ($past(
      i_commit_req
  ) && !commit_given_r))
  else begin
    errors++;
    $error("ut_arbiter_props: commit without a request or twice for one request");
  end

  a_commit_acked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit_ack == tok_commit)
  else begin
    errors++;
    $error("ut_arbiter_props: commit ack without its token");
  end
  // Lemmas
  h_open_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ahead_in_pkt == i_pkt_open)
  else begin
    errors++;
    $error("ut_arbiter_props: packet framing differs from the forwarder");
  end

  h_open_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ahead_in_pkt |-> (i_exp_known && (ahead_pkt_seq == i_exp) && (ahead_pkt_seq < SEQ_SPACE)))
  else begin
    errors++;
    $error("ut_arbiter_props: open packet is not the expected sequence");
  end

  h_expected_accounted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ahead_have_good |-> (i_exp_known && (i_exp == ahead_last_good + 1'b1 + ahead_lost + now_pending)))
  else begin
    errors++;
    $error("ut_arbiter_props: expected sequence not accounted for");
  end

  h_frame_ids :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ahead_started ? ((i_frame_count == frame_id_t'(ahead_last_fid + 1'b1)) &&
                     (i_frame_current == ahead_last_fid)) :
                    ((i_frame_count == '0) && (i_frame_current == '0) && !ahead_in_pkt))
  else begin
    errors++;
    $error("ut_arbiter_props: frame ID counter out of step with the stream");
  end

  h_commit_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_msg_open == now_msg_open) && (i_ack_given == now_given) &&
      (!commit_given_r || req_seen_r))
  else begin
    errors++;
    $error("ut_arbiter_props: message boundary or commit handshake out of step");
  end

  h_skid_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_skid_valid |-> ((i_skid_tok.kind == TOK_FIELD) || skid_start || skid_end))
  else begin
    errors++;
    $error("ut_arbiter_props: a token that can wait is in the skid");
  end

  h_first_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_exp_known && !ahead_have_good) |-> (i_good_replay && !i_loss_pending))
  else begin
    errors++;
    $error("ut_arbiter_props: expected sequence known before the first packet");
  end

  h_expected_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_exp_known |-> (i_exp <= SEQ_SPACE))
  else begin
    errors++;
    $error("ut_arbiter_props: expected sequence outside the tracked space");
  end

  h_loss_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_loss_pending |-> (ahead_have_good && (i_loss_count != '0) && (i_loss_count < SEQ_SPACE)))
  else begin
    errors++;
    $error("ut_arbiter_props: pending loss out of range");
  end

  h_forwarded_below :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      have_good_r ? ((last_good_r < SEQ_SPACE) && (lost_since_r <= SEQ_SPACE) &&
                     ((forwarded_r >> (last_good_r + 1'b1)) == '0)) :
                    ((forwarded_r == '0) && (lost_since_r == '0)))
  else begin
    errors++;
    $error("ut_arbiter_props: forwarded set above the last good sequence");
  end
`endif

endmodule

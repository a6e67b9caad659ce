// A/B feed arbiter. Packets are forwarded one at a time in sequence order,
// live from a line's parser or from that line's standby buffer, which
// captures the copy of the packet in flight and every later packet while
// forwarding is busy. A gap waits for the window and then resynchronises on
// the lowest buffered packet. A commit takes the first message boundary of
// the stream, and the token it displaces waits a cycle in a one-entry skid.
module ut_feed_arbiter
  import ut_pkg::*;
  import ut_arb_pkg::*;
#(
    parameter int unsigned RING_WORDS = 1024,
    parameter int unsigned MAX_FRAME_WORDS = (MAX_PAYLOAD_BYTES - PKT_HDR_BYTES) / 4,
    parameter int unsigned DESC_DEPTH = 128,
    parameter int unsigned TIME_W = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // Parsed lines, index 0 is line A
    input logic          [1:0] i_hdr_valid,
    input pkt_hdr_t      [1:0] i_hdr,
    input logic          [1:0] i_field_valid,
    input line_field_t   [1:0] i_field,
    input logic          [1:0] i_vrd_valid,
    input line_verdict_t [1:0] i_vrd,

    // Configuration
    input  logic   [GAP_W-1:0] i_gap_window,
    input  logic               i_commit_req,
    input  epoch_t             i_commit_epoch,
    output logic               o_commit_ack,

    // Message stream
    output logic     o_tok_valid,
    output msg_tok_t o_tok,

    // Loss and statistics
    output logic       o_lost_valid,
    output seq_t       o_lost_count,
    output logic [7:0] o_stat
);

  typedef enum logic [1:0] {
    FWD_IDLE,
    FWD_LIVE,
    FWD_REPLAY
  } fwd_e;

  typedef enum logic {
    MODE_NORMAL,
    MODE_RESYNC
  } mode_e;

  typedef enum logic {
    RP_START,
    RP_BODY
  } rp_phase_e;

  typedef enum logic [2:0] {
    SEL_NONE,
    SEL_LIVE,
    SEL_WITHDRAW,
    SEL_REPLAY_FIELD,
    SEL_LOSS,
    SEL_REPLAY_START,
    SEL_REPLAY_END
  } sel_e;

  localparam int unsigned LEN_W = $clog2(MAX_FRAME_WORDS + 1);

  // Statistics bits
  localparam int unsigned STAT_FORWARDED = 0;
  localparam int unsigned STAT_DUPLICATE = 1;
  localparam int unsigned STAT_BUSY_DROP = 2;
  localparam int unsigned STAT_WITHDRAWN = 3;
  localparam int unsigned STAT_REPLAYED = 4;
  localparam int unsigned STAT_GAP_OPENED = 5;
  localparam int unsigned STAT_GAP_FILLED = 6;
  localparam int unsigned STAT_GAP_EXPIRED = 7;

  // Registered state
  mode_e mode_r;
  logic exp_known_r;
  seq_t exp_r;
  fwd_e fwd_r;
  logic fwd_line_r;
  line_frame_id_t live_fid_r;
  rp_phase_e rp_phase_r;
  logic [LEN_W-1:0] rp_off_r;
  logic rd_inflight_r;
  frame_id_t fid_cnt_r;
  frame_id_t cur_fid_r;
  logic msg_open_r;
  logic loss_pending_r;
  seq_t loss_base_r;
  seq_t loss_count;
  logic gap_prev_r;
  logic [TIME_W-1:0] now_r;
  logic ack_given_r;
  logic skid_valid_r;
  msg_tok_t skid_tok_r;

  logic tok_valid_r;
  msg_tok_t tok_r;
  logic commit_ack_r;
  logic lost_valid_r;
  seq_t lost_count_r;
  logic [7:0] stat_r;

  // Standby buffers
  logic [1:0] buf_empty;
  logic [1:0] buf_can_capture;
  seq_t [1:0] head_seq;
  msg_idx_t [1:0] head_count;
  logic [1:0] head_good;
  logic [1:0][LEN_W-1:0] head_len;
  logic [1:0][TIME_W-1:0] head_age;
  seq_t [1:0] tail_seq;
  logic [1:0] cap_is_head;
  logic [1:0] vrd_bad;
  verdict_e [1:0] vrd_code;
  logic [1:0] buf_pop;
  logic [1:0] buf_rd_en;
  ring_word_t [1:0] rd_data;
  logic [1:0] capture;

  for (genvar l = 0; l < 2; l++) begin : g_line
    ut_standby_buffer #(
        .RING_WORDS     (RING_WORDS),
        .MAX_FRAME_WORDS(MAX_FRAME_WORDS),
        .DESC_DEPTH     (DESC_DEPTH),
        .TIME_W         (TIME_W)
    ) u_standby (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_now        (now_r),
        .i_capture    (capture[l]),
        .i_hdr        (i_hdr[l]),
        .i_field_valid(i_field_valid[l]),
        .i_field      (i_field[l]),
        .i_vrd_valid  (i_vrd_valid[l]),
        .i_vrd        (i_vrd[l]),
        .o_empty      (buf_empty[l]),
        .o_can_capture(buf_can_capture[l]),
        .o_head_seq   (head_seq[l]),
        .o_head_count (head_count[l]),
        .o_head_good  (head_good[l]),
        .o_head_len   (head_len[l]),
        .o_head_age   (head_age[l]),
        .o_tail_seq   (tail_seq[l]),
        .o_cap_is_head(cap_is_head[l]),
        .o_vrd_bad    (vrd_bad[l]),
        .o_vrd_code   (vrd_code[l]),
        .i_pop        (buf_pop[l]),
        .i_rd_en      (buf_rd_en[l]),
        .i_rd_offset  (rp_off_r),
        .o_rd_data    (rd_data[l])
    );
  end

  // Sequence compares
  logic [1:0] head_eq;
  logic [1:0] head_below;
  logic [1:0] head_ready_above;
  logic [1:0] hdr_eq;
  logic [1:0] hdr_below;
  logic [1:0] hdr_in_order;

  // A head whose frame fails in this cycle is removed now, so it is no candidate
  logic [1:0] head_valid;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      head_valid[l] = !buf_empty[l] && !(vrd_bad[l] && cap_is_head[l]);
      head_eq[l] = exp_known_r && head_valid[l] && (head_seq[l] == exp_r);
      head_below[l] = exp_known_r && head_valid[l] && (head_seq[l] < exp_r);
      head_ready_above[l] = head_valid[l] && head_good[l] && !head_eq[l] && !head_below[l];
      hdr_eq[l] = exp_known_r && (i_hdr[l].seq == exp_r);
      hdr_below[l] = exp_known_r && (i_hdr[l].seq < exp_r);
      hdr_in_order[l] = buf_empty[l] || (i_hdr[l].seq > tail_seq[l]);
    end
  end

  // Packet start decisions
  logic idle;
  logic normal;
  logic [1:0] start_replay;
  logic [1:0] live;
  logic start_normal;
  logic resync_line;
  logic resync_go;
  logic loss_now;
  logic start_any_replay;
  logic start_line;

  assign idle = (fwd_r == FWD_IDLE);
  assign normal = (mode_r == MODE_NORMAL);

  assign start_replay[0] = idle && normal && head_eq[0];
  assign start_replay[1] = idle && normal && !head_eq[0] && head_eq[1];
  assign live[0] = idle && normal && !(|head_eq) && i_hdr_valid[0] && hdr_eq[0];
  assign live[1] = idle && normal && !(|head_eq) && !live[0] && i_hdr_valid[1] && hdr_eq[1];
  assign start_normal = (|start_replay) || (|live);

  // Resynchronise on the lowest head once its verdict is good, line A on ties
  assign resync_line = !head_valid[0] || (head_valid[1] && (head_seq[1] < head_seq[0]));
  assign resync_go = idle && !normal && head_valid[resync_line] &&
                     !head_below[resync_line] && head_good[resync_line];
  assign loss_now = resync_go && exp_known_r && !head_eq[resync_line];
  // The lost count is formed from registers while it waits: expected holds
  // the resynchronised head until its loss token has left, and the base
  // keeps the expected sequence it replaced. This keeps the 64-bit
  // subtraction out of the cycle that picks the head.
  assign loss_count = seq_minus(exp_r, loss_base_r);

  assign start_any_replay = (|start_replay) || resync_go;
  assign start_line = resync_go ? resync_line : start_replay[1];

  // Headers that do not start a live packet
  logic [1:0] hdr_other;
  logic [1:0] drop_dup;
  logic [1:0] drop_busy;
  logic [1:0] discard;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      hdr_other[l] = i_hdr_valid[l] && !live[l];
      drop_dup[l]  = hdr_other[l] && hdr_below[l];
      capture[l]   = hdr_other[l] && !hdr_below[l] && hdr_in_order[l] && buf_can_capture[l];
      drop_busy[l] = hdr_other[l] && !hdr_below[l] && !capture[l];
      discard[l]   = head_below[l] && !((fwd_r == FWD_REPLAY) && (fwd_line_r == l[0]));
    end
  end

  // Gap window
  logic gap_now;
  logic expire;

  assign gap_now = idle && normal && !start_normal && (|head_ready_above);
  // The window runs from the verdict of the packet beyond the gap, so a gap
  // found late behind a backlog does not wait a second window
  logic [1:0] head_expired;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      head_expired[l] = head_ready_above[l] && (head_age[l] >= TIME_W'(i_gap_window));
    end
  end

  assign expire = gap_now && (|head_expired);

  // Replay extractor
  logic replaying;
  logic rp_bad_now;
  logic rd_avail;
  logic rd_line;
  logic rp_end_ready;

  assign replaying = (fwd_r == FWD_REPLAY);
  assign rp_bad_now = replaying && vrd_bad[fwd_line_r] && cap_is_head[fwd_line_r];
  assign rd_avail = rp_off_r < head_len[fwd_line_r];
  assign rd_line = replaying ? fwd_line_r : start_replay[1];
  assign rp_end_ready = replaying && (rp_phase_r == RP_BODY) && !rd_avail &&
                        !rd_inflight_r && head_good[fwd_line_r];

  // Commit insertion. At a boundary with the skid empty the commit takes the
  // output slot, and a token that cannot wait goes into the skid instead.
  logic commit_pending;
  logic commit_go;
  logic slot_taken;

  assign commit_pending = i_commit_req && !ack_given_r;
  assign commit_go = commit_pending && !skid_valid_r && !msg_open_r;
  assign slot_taken = skid_valid_r || commit_go;

  // Stream source, live tokens first
  logic live_tok;
  sel_e sel;

  assign live_tok = ((fwd_r == FWD_LIVE) &&
                     (i_field_valid[fwd_line_r] || i_vrd_valid[fwd_line_r])) || (|live);

  always_comb begin
    if (live_tok) begin
      sel = SEL_LIVE;
    end else if (rp_bad_now && (rp_phase_r == RP_BODY)) begin
      sel = SEL_WITHDRAW;
    end else if (rd_inflight_r && !rp_bad_now) begin
      sel = SEL_REPLAY_FIELD;
    end else if (slot_taken) begin
      sel = SEL_NONE;
    end else if (loss_pending_r) begin
      sel = SEL_LOSS;
    end else if (|start_replay) begin
      sel = SEL_REPLAY_START;
    end else if (replaying && (rp_phase_r == RP_START) && !rp_bad_now) begin
      sel = SEL_REPLAY_START;
    end else if (rp_end_ready) begin
      sel = SEL_REPLAY_END;
    end else begin
      sel = SEL_NONE;
    end
  end

  // Read issue, one word a cycle. The read is held while a replayed word
  // goes into the skid, so that the skid empties in the next cycle. A replay
  // that starts from idle reads its first word in its start cycle, at offset
  // zero, before fwd_line_r names its line.
  logic skid_load;
  logic rd_first;
  logic rd_issue;

  assign skid_load = slot_taken && (sel != SEL_NONE);
  assign rd_first = !replaying && (sel == SEL_REPLAY_START) && (head_len[rd_line] != '0);
  assign rd_issue = rd_first || (replaying && !rp_bad_now && rd_avail &&
                    ((rp_phase_r == RP_BODY) || (sel == SEL_REPLAY_START)) && !skid_load);

  always_comb begin
    buf_rd_en = '0;
    buf_rd_en[rd_line] = rd_issue;
    buf_pop = discard;
    if (sel == SEL_REPLAY_END) begin
      buf_pop[fwd_line_r] = 1'b1;
    end
  end

  // Token
  msg_tok_t tok;
  logic live_end_good;
  logic tok_start;

  always_comb begin
    tok = '0;
    tok.frame_id = cur_fid_r;
    live_end_good = 1'b0;
    tok_start = 1'b0;
    unique case (sel)
      SEL_LIVE: begin
        if (|live) begin
          tok.kind = TOK_FRAME_START;
          tok.frame_id = fid_cnt_r;
          tok.msg_idx = i_hdr[live[1]].count;
          tok.data = i_hdr[live[1]].seq;
          tok_start = 1'b1;
        end else if (i_vrd_valid[fwd_line_r]) begin
          tok.kind = TOK_FRAME_END;
          tok.data[3:0] = i_vrd[fwd_line_r].verdict;
          live_end_good = (i_vrd[fwd_line_r].verdict == VRD_GOOD);
        end else begin
          tok.kind = TOK_FIELD;
          tok.msg_idx = i_field[fwd_line_r].msg_idx;
          tok.mtype = i_field[fwd_line_r].mtype;
          tok.field = i_field[fwd_line_r].field;
          tok.last = i_field[fwd_line_r].last;
          tok.data[31:0] = i_field[fwd_line_r].data;
        end
      end
      SEL_WITHDRAW: begin
        tok.kind = TOK_FRAME_END;
        tok.data[3:0] = vrd_code[fwd_line_r];
      end
      SEL_REPLAY_FIELD: begin
        tok.kind = TOK_FIELD;
        tok.msg_idx = rd_data[fwd_line_r].msg_idx;
        tok.mtype = rd_data[fwd_line_r].mtype;
        tok.field = rd_data[fwd_line_r].field;
        tok.last = rd_data[fwd_line_r].last;
        tok.data[31:0] = rd_data[fwd_line_r].data;
      end
      SEL_LOSS: begin
        tok.kind = TOK_LOSS;
        tok.data = loss_count;
      end
      // The head being started always holds the expected sequence
      SEL_REPLAY_START: begin
        tok.kind = TOK_FRAME_START;
        tok.frame_id = fid_cnt_r;
        tok.msg_idx = head_count[rd_line];
        tok.data = exp_r;
        tok_start = 1'b1;
      end
      SEL_REPLAY_END: begin
        tok.kind = TOK_FRAME_END;
        tok.data[3:0] = VRD_GOOD;
      end
      SEL_NONE: begin
      end
    endcase
  end

  // Output slot: the skid first, then a commit, then the stream source
  logic out_valid;
  msg_tok_t out_tok;

  always_comb begin
    out_valid = (sel != SEL_NONE);
    out_tok   = tok;
    if (skid_valid_r) begin
      out_valid = 1'b1;
      out_tok   = skid_tok_r;
    end else if (commit_go) begin
      out_valid = 1'b1;
      out_tok = '0;
      out_tok.kind = TOK_COMMIT;
      out_tok.frame_id = cur_fid_r;
      out_tok.data = 64'(i_commit_epoch);
    end
  end

  // Forwarder state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r <= MODE_RESYNC;
      exp_known_r <= 1'b0;
      exp_r <= '0;
      fwd_r <= FWD_IDLE;
      fwd_line_r <= 1'b0;
      live_fid_r <= '0;
      rp_phase_r <= RP_START;
      rp_off_r <= '0;
      rd_inflight_r <= 1'b0;
      loss_pending_r <= 1'b0;
      loss_base_r <= '0;
    end else begin
      rd_inflight_r <= rd_issue;
      if (rd_issue) begin
        rp_off_r <= rp_off_r + 1'b1;
      end

      case (fwd_r)
        FWD_IDLE: begin
          if (|live) begin
            fwd_r <= FWD_LIVE;
            fwd_line_r <= live[1];
            live_fid_r <= i_hdr[live[1]].frame_id;
          end else if (start_any_replay) begin
            fwd_r <= FWD_REPLAY;
            fwd_line_r <= start_line;
            rp_phase_r <= (sel == SEL_REPLAY_START) ? RP_BODY : RP_START;
          end
          if (resync_go) begin
            mode_r <= MODE_NORMAL;
            exp_known_r <= 1'b1;
            exp_r <= head_seq[resync_line];
            loss_pending_r <= loss_now;
            loss_base_r <= exp_r;
          end else if (expire) begin
            mode_r <= MODE_RESYNC;
          end
        end
        FWD_LIVE: begin
          if (i_vrd_valid[fwd_line_r]) begin
            fwd_r <= FWD_IDLE;
            if (live_end_good) begin
              exp_r <= exp_r + 1'b1;
            end
          end
        end
        FWD_REPLAY: begin
          if (rp_bad_now) begin
            fwd_r <= FWD_IDLE;
            rd_inflight_r <= 1'b0;
            rp_off_r <= '0;
          end else if (sel == SEL_REPLAY_START) begin
            rp_phase_r <= RP_BODY;
          end else if (sel == SEL_REPLAY_END) begin
            fwd_r <= FWD_IDLE;
            exp_r <= exp_r + 1'b1;
            rp_off_r <= '0;
          end
        end
        default: begin
          fwd_r <= FWD_IDLE;
        end
      endcase

      if (sel == SEL_LOSS) begin
        loss_pending_r <= 1'b0;
      end
    end
  end

  // Frame IDs, boundaries, gap timer and commit handshake
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fid_cnt_r   <= '0;
      cur_fid_r   <= '0;
      msg_open_r  <= 1'b0;
      gap_prev_r  <= 1'b0;
      now_r       <= '0;
      ack_given_r <= 1'b0;
    end else begin
      if (tok_start) begin
        fid_cnt_r <= fid_cnt_r + 1'b1;
        cur_fid_r <= fid_cnt_r;
      end

      if (out_valid) begin
        if (out_tok.kind == TOK_FIELD) begin
          msg_open_r <= !out_tok.last;
        end else if ((out_tok.kind == TOK_FRAME_START) || (out_tok.kind == TOK_FRAME_END)) begin
          msg_open_r <= 1'b0;
        end
      end

      gap_prev_r <= gap_now;
      now_r <= now_r + 1'b1;

      if (!i_commit_req) begin
        ack_given_r <= 1'b0;
      end else if (commit_go) begin
        ack_given_r <= 1'b1;
      end
    end
  end

  // Skid
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skid_valid_r <= 1'b0;
    end else begin
      skid_valid_r <= skid_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (skid_load) begin
      skid_tok_r <= tok;
    end
  end

  // Output registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tok_valid_r <= 1'b0;
      commit_ack_r <= 1'b0;
      lost_valid_r <= 1'b0;
      lost_count_r <= '0;
      stat_r <= '0;
    end else begin
      tok_valid_r  <= out_valid;
      commit_ack_r <= commit_go;
      lost_valid_r <= (sel == SEL_LOSS);
      if (sel == SEL_LOSS) begin
        lost_count_r <= loss_count;
      end
      stat_r[STAT_FORWARDED] <= out_valid && (out_tok.kind == TOK_FRAME_START);
      stat_r[STAT_DUPLICATE] <= (|drop_dup) || (|discard);
      stat_r[STAT_BUSY_DROP] <= |drop_busy;
      stat_r[STAT_WITHDRAWN] <= out_valid && (out_tok.kind == TOK_FRAME_END) &&
          (verdict_e'(out_tok.data[3:0]) != VRD_GOOD);
      stat_r[STAT_REPLAYED] <= (sel == SEL_REPLAY_START);
      stat_r[STAT_GAP_OPENED] <= gap_now && !gap_prev_r;
      stat_r[STAT_GAP_FILLED] <= gap_prev_r && start_normal;
      stat_r[STAT_GAP_EXPIRED] <= expire;
    end
  end

  always_ff @(posedge i_clk) begin
    tok_r <= out_tok;
  end

  assign o_tok_valid = tok_valid_r;
  assign o_tok = tok_r;
  assign o_commit_ack = commit_ack_r;
  assign o_lost_valid = lost_valid_r;
  assign o_lost_count = lost_count_r;
  assign o_stat = stat_r;

`ifndef SYNTHESIS
  // Token framing seen at the output
  logic in_pkt_r;
  logic in_msg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_pkt_r <= 1'b0;
    end else if (tok_valid_r && (tok_r.kind == TOK_FRAME_START)) begin
      in_pkt_r <= 1'b1;
    end else if (tok_valid_r && (tok_r.kind == TOK_FRAME_END)) begin
      in_pkt_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_msg_r <= 1'b0;
    end else if (tok_valid_r && (tok_r.kind == TOK_FIELD)) begin
      in_msg_r <= !tok_r.last;
    end else if (tok_valid_r && ((tok_r.kind == TOK_FRAME_START) || (tok_r.kind == TOK_FRAME_END))) begin
      in_msg_r <= 1'b0;
    end
  end

  // Message state once the token now on the output is counted
  logic out_msg_open;

  always_comb begin
    out_msg_open = in_msg_r;
    if (tok_valid_r && (tok_r.kind == TOK_FIELD)) begin
      out_msg_open = !tok_r.last;
    end else if (tok_valid_r && ((tok_r.kind == TOK_FRAME_START) || (tok_r.kind == TOK_FRAME_END))) begin
      out_msg_open = 1'b0;
    end
  end

  for (genvar l = 0; l < 2; l++) begin : g_line_checks
    a_one_event :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {i_hdr_valid[l], i_field_valid[l], i_vrd_valid[l]}
    ))
    else $error("ut_feed_arbiter: line %0d presents two events in one cycle", l);
  end

  a_live_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((fwd_r == FWD_LIVE) && i_field_valid[fwd_line_r]) |->
      (i_field[fwd_line_r].frame_id == live_fid_r))
  else $error("ut_feed_arbiter: live field of another frame");

  a_live_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (fwd_r == FWD_LIVE) |-> !i_hdr_valid[fwd_line_r])
  else $error("ut_feed_arbiter: header on the live line before its verdict");

  a_normal_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) normal |-> exp_known_r)
  else $error("ut_feed_arbiter: normal mode without an expected sequence");

  a_start_framing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (tok_valid_r && (tok_r.kind == TOK_FRAME_START)) |-> !in_pkt_r)
  else $error("ut_feed_arbiter: frame start inside a packet");

  a_end_framing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (tok_valid_r && ((tok_r.kind == TOK_FRAME_END) || (tok_r.kind == TOK_FIELD))) |-> in_pkt_r)
  else $error("ut_feed_arbiter: field or frame end outside a packet");

  a_loss_between :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (tok_valid_r && (tok_r.kind == TOK_LOSS)) |-> !in_pkt_r)
  else $error("ut_feed_arbiter: loss inside a packet");

  a_commit_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (tok_valid_r && (tok_r.kind == TOK_COMMIT)) |-> !in_msg_r)
  else $error("ut_feed_arbiter: commit inside a message");

  a_commit_first_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (commit_pending && !skid_valid_r && !out_msg_open) |=> o_commit_ack)
  else $error("ut_feed_arbiter: commit missed a message boundary");

  a_ack_with_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_commit_ack |-> (o_tok_valid && (o_tok.kind == TOK_COMMIT)))
  else $error("ut_feed_arbiter: commit ack without a commit token");

  a_replay_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) replaying |-> !buf_empty[fwd_line_r])
  else $error("ut_feed_arbiter: replay without a buffered packet");

  a_offset_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !replaying |-> (rp_off_r == '0))
  else $error("ut_feed_arbiter: replay offset left over outside a replay");

  a_start_sequence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sel == SEL_REPLAY_START) |-> (!buf_empty[rd_line] && (head_seq[rd_line] == exp_r)))
  else $error("ut_feed_arbiter: replay start of a head that is not the expected packet");

  a_replay_data_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rd_inflight_r && !rp_bad_now) |-> (sel == SEL_REPLAY_FIELD))
  else $error("ut_feed_arbiter: replayed word lost its output slot");

  // Only a token that cannot wait goes into the skid, and the skid empties
  // in the first cycle that brings no such token
  a_skid_due_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      skid_load |-> ((sel == SEL_LIVE) || (sel == SEL_WITHDRAW) || (sel == SEL_REPLAY_FIELD)))
  else $error("ut_feed_arbiter: a token that can wait went into the skid");

  a_skid_drains :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (skid_valid_r && !live_tok && !rd_inflight_r && !rp_bad_now) |=> !skid_valid_r)
  else $error("ut_feed_arbiter: skid kept a token in an idle cycle");

  a_skid_replay_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (skid_valid_r && replaying) |-> !rd_inflight_r)
  else $error("ut_feed_arbiter: replayed word read while the skid was full");

  a_loss_expected_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) loss_pending_r |=> $stable(exp_r))
  else $error("ut_feed_arbiter: expected moved while a loss token waited");
`endif

endmodule

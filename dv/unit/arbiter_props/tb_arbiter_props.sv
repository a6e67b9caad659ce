// Random parser traffic into two arbiters, one at the formal sizes and one at
// the production sizes, with the proved properties running as concurrent SVA
`timescale 1ns / 1ps
module tb_arbiter_props;
  import ut_pkg::*;

  localparam int unsigned EPISODES = 400;
  localparam int unsigned SEQ_SPACE = 64;
  localparam int unsigned SMALL_FRAME_WORDS = 3;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Shared stimulus
  logic [1:0] hdr_valid;
  pkt_hdr_t [1:0] hdr;
  logic [1:0] field_valid;
  line_field_t [1:0] field;
  logic [1:0] vrd_valid;
  line_verdict_t [1:0] vrd;
  logic [23:0] gap_window;
  logic commit_req;
  epoch_t commit_epoch;

  // Arbiter at the formal sizes
  logic small_commit_ack;
  logic small_tok_valid;
  msg_tok_t small_tok;
  logic small_lost_valid;
  seq_t small_lost_count;
  logic [7:0] small_stat;

  ut_feed_arbiter #(
      .RING_WORDS     (4),
      .MAX_FRAME_WORDS(SMALL_FRAME_WORDS),
      .DESC_DEPTH     (2),
      .TIME_W         (4)
  ) u_small (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_hdr_valid   (hdr_valid),
      .i_hdr         (hdr),
      .i_field_valid (field_valid),
      .i_field       (field),
      .i_vrd_valid   (vrd_valid),
      .i_vrd         (vrd),
      .i_gap_window  (gap_window),
      .i_commit_req  (commit_req),
      .i_commit_epoch(commit_epoch),
      .o_commit_ack  (small_commit_ack),
      .o_tok_valid   (small_tok_valid),
      .o_tok         (small_tok),
      .o_lost_valid  (small_lost_valid),
      .o_lost_count  (small_lost_count),
      .o_stat        (small_stat)
  );

  // Arbiter at the production sizes
  logic full_commit_ack;
  logic full_tok_valid;
  msg_tok_t full_tok;
  logic full_lost_valid;
  seq_t full_lost_count;
  logic [7:0] full_stat;

  ut_feed_arbiter u_full (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_hdr_valid   (hdr_valid),
      .i_hdr         (hdr),
      .i_field_valid (field_valid),
      .i_field       (field),
      .i_vrd_valid   (vrd_valid),
      .i_vrd         (vrd),
      .i_gap_window  (gap_window),
      .i_commit_req  (commit_req),
      .i_commit_epoch(commit_epoch),
      .o_commit_ack  (full_commit_ack),
      .o_tok_valid   (full_tok_valid),
      .o_tok         (full_tok),
      .o_lost_valid  (full_lost_valid),
      .o_lost_count  (full_lost_count),
      .o_stat        (full_stat)
  );

  // Properties, as in the formal harness (FWD_LIVE 1, FWD_REPLAY 2, RP_BODY 1)
  ut_arbiter_props #(
      .SEQ_SPACE(SEQ_SPACE)
  ) u_small_props (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_commit_req(commit_req),
      .i_commit_ack(small_commit_ack),
      .i_tok_valid(small_tok_valid),
      .i_tok(small_tok),
      .i_lost_valid(small_lost_valid),
      .i_lost_count(small_lost_count),
      .i_live_due(u_small.live_tok),
      .i_field_due(u_small.rd_inflight_r && !u_small.rp_bad_now),
      .i_withdraw_due(u_small.rp_bad_now && (u_small.rp_phase_r == 1'b1)),
      .i_exp_known(u_small.exp_known_r),
      .i_exp(u_small.exp_r),
      .i_loss_pending(u_small.loss_pending_r),
      .i_loss_count(u_small.loss_count),
      .i_pkt_open    ((u_small.fwd_r == 2'd1) || ((u_small.fwd_r == 2'd2) && (u_small.rp_phase_r == 1'b1))),
      .i_frame_count(u_small.fid_cnt_r),
      .i_frame_current(u_small.cur_fid_r),
      .i_msg_open(u_small.msg_open_r),
      .i_ack_given(u_small.ack_given_r),
      .i_good_replay((u_small.fwd_r == 2'd2) && u_small.head_good[u_small.fwd_line_r]),
      .i_skid_valid(u_small.skid_valid_r),
      .i_skid_tok(u_small.skid_tok_r)
  );

  ut_arbiter_props #(
      .SEQ_SPACE(SEQ_SPACE)
  ) u_full_props (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_commit_req(commit_req),
      .i_commit_ack(full_commit_ack),
      .i_tok_valid(full_tok_valid),
      .i_tok(full_tok),
      .i_lost_valid(full_lost_valid),
      .i_lost_count(full_lost_count),
      .i_live_due(u_full.live_tok),
      .i_field_due(u_full.rd_inflight_r && !u_full.rp_bad_now),
      .i_withdraw_due(u_full.rp_bad_now && (u_full.rp_phase_r == 1'b1)),
      .i_exp_known(u_full.exp_known_r),
      .i_exp(u_full.exp_r),
      .i_loss_pending(u_full.loss_pending_r),
      .i_loss_count(u_full.loss_count),
      .i_pkt_open    ((u_full.fwd_r == 2'd1) || ((u_full.fwd_r == 2'd2) && (u_full.rp_phase_r == 1'b1))),
      .i_frame_count(u_full.fid_cnt_r),
      .i_frame_current(u_full.cur_fid_r),
      .i_msg_open(u_full.msg_open_r),
      .i_ack_given(u_full.ack_given_r),
      .i_good_replay((u_full.fwd_r == 2'd2) && u_full.head_good[u_full.fwd_line_r]),
      .i_skid_valid(u_full.skid_valid_r),
      .i_skid_tok(u_full.skid_tok_r)
  );


  // Line schedules, one event per line and cycle
  typedef enum {
    EV_HDR,
    EV_FIELD,
    EV_VRD
  } ev_kind_e;

  typedef struct {
    ev_kind_e kind;
    pkt_hdr_t hdr;
    line_field_t fld;
    line_verdict_t vrd;
  } ev_t;

  ev_t sched[2][int];
  int cycle;
  int line_free[2];
  line_frame_id_t line_fid[2];

  // One frame on one line: header, up to three words in whole messages, verdict
  function automatic void add_frame(int line, seq_t seq, verdict_e verdict);
    ev_t e;
    int  t;
    int  words;
    int  in_msg;
    t = line_free[line] + $urandom_range(3);
    e = '{default: '0, kind: EV_HDR};
    e.hdr.frame_id = line_fid[line];
    e.hdr.seq = seq;
    e.hdr.count = msg_idx_t'(($urandom_range(9) == 0) ? 0 : $urandom_range(2, 1));
    sched[line][t] = e;
    t += 1 + $urandom_range(1);
    words  = $urandom_range(SMALL_FRAME_WORDS);
    in_msg = 0;
    for (int w = 0; w < words; w++) begin
      e = '{default: '0, kind: EV_FIELD};
      e.fld.frame_id = line_fid[line];
      e.fld.mtype = MSG_BBO;
      e.fld.field = field_t'(in_msg);
      e.fld.last = (w == words - 1) || ($urandom_range(2) == 0);
      e.fld.data = $urandom;
      sched[line][t] = e;
      in_msg = e.fld.last ? 0 : in_msg + 1;
      t += 1 + (($urandom_range(4) == 0) ? $urandom_range(2, 1) : 0);
    end
    e = '{default: '0, kind: EV_VRD};
    e.vrd.frame_id = line_fid[line];
    e.vrd.verdict = verdict;
    sched[line][t] = e;
    line_fid[line]++;
    line_free[line] = t + 1;
  endfunction

  function automatic verdict_e bad_verdict();
    return verdict_e'($urandom_range(VRD_RESET, VRD_FCS));
  endfunction

  // One line's copy of packets first to last, with faults drawn per packet
  function automatic void plan_line(int line, seq_t first, int count, int fault_pct);
    seq_t held;
    bit   holding;
    holding = 0;
    for (int k = 0; k < count; k++) begin
      seq_t seq;
      int   pick;
      seq  = first + seq_t'(k);
      pick = $urandom_range(99);
      if (pick >= fault_pct) begin
        add_frame(line, seq, VRD_GOOD);
      end else begin
        case ($urandom_range(
            5
        ))
          0: ;
          1: add_frame(line, seq, bad_verdict());
          2: add_frame(line, seq_t'($urandom_range(SEQ_SPACE - 1)), bad_verdict());
          3: begin
            add_frame(line, seq, VRD_GOOD);
            add_frame(line, seq, VRD_GOOD);
          end
          4: begin
            held = seq;
            holding = 1;
          end
          default: add_frame(line, seq_t'($urandom_range(SEQ_SPACE - 1)), VRD_GOOD);
        endcase
      end
      if (holding && (held != seq)) begin
        add_frame(line, held, VRD_GOOD);
        holding = 0;
      end
    end
  endfunction

  // Drive the scheduled events between clock edges
  always @(negedge clk) begin
    hdr_valid <= '0;
    field_valid <= '0;
    vrd_valid <= '0;
    hdr <= '0;
    field <= '0;
    vrd <= '0;
    if (rst_n) begin
      for (int l = 0; l < 2; l++) begin
        if (sched[l].exists(cycle)) begin
          case (sched[l][cycle].kind)
            EV_HDR: begin
              hdr_valid[l] <= 1'b1;
              hdr[l] <= sched[l][cycle].hdr;
            end
            EV_FIELD: begin
              field_valid[l] <= 1'b1;
              field[l] <= sched[l][cycle].fld;
            end
            default: begin
              vrd_valid[l] <= 1'b1;
              vrd[l] <= sched[l][cycle].vrd;
            end
          endcase
        end
      end
    end
  end

  // Commit requests, dropped after the ack or at random
  always @(negedge clk) begin
    if (!rst_n) begin
      commit_req <= 1'b0;
    end else if (commit_req && (small_commit_ack || ($urandom_range(40) == 0))) begin
      commit_req <= 1'b0;
    end else if (!commit_req && ($urandom_range(30) == 0)) begin
      commit_req   <= 1'b1;
      commit_epoch <= epoch_t'($urandom);
    end
  end

  // Event counts, to show that each property had something to check
  typedef struct {
    int unsigned good;
    int unsigned withdrawn;
    int unsigned losses;
    int unsigned commits;
    int unsigned replays;
    int unsigned expiries;
    int unsigned refusals;
  } counts_t;

  counts_t small_counts;
  counts_t full_counts;

  function automatic void count_events(ref counts_t c, input logic valid, input msg_tok_t tok,
                                       input logic [7:0] stat);
    if (valid && (tok.kind == TOK_FRAME_END) && (tok.data[3:0] == VRD_GOOD)) c.good++;
    if (valid && (tok.kind == TOK_LOSS)) c.losses++;
    if (valid && (tok.kind == TOK_COMMIT)) c.commits++;
    if (stat[3]) c.withdrawn++;
    if (stat[4]) c.replays++;
    if (stat[7]) c.expiries++;
    if (stat[2]) c.refusals++;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      count_events(small_counts, small_tok_valid, small_tok, small_stat);
      count_events(full_counts, full_tok_valid, full_tok, full_stat);
    end
  end

  // Episodes: reset, two lines of faulty traffic, and either a drain or a
  // reset in mid-traffic
  int unsigned passed;
  int unsigned failed;

  function automatic bit report(string name, counts_t c, int unsigned errors);
    bit ok;
    ok = (errors == 0) && (c.good > 0) && (c.withdrawn > 0) && (c.losses > 0) &&
         (c.commits > 0) && (c.replays > 0) && (c.expiries > 0) && (c.refusals > 0);
    $display(
        "%s %s  good %0d withdrawn %0d losses %0d commits %0d replays %0d expiries %0d refusals %0d errors %0d",
        name, ok ? "pass" : "FAIL", c.good, c.withdrawn, c.losses, c.commits, c.replays,
        c.expiries, c.refusals, errors);
    return ok;
  endfunction

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    gap_window = '0;
    small_counts = '{default: 0};
    full_counts = '{default: 0};
    for (int episode = 0; episode < EPISODES; episode++) begin
      int   stop;
      int   skew;
      seq_t first;
      int   packets;
      int   fault_pct;

      // Reset changes between edges, where disable iff sees it
      @(negedge clk);
      rst_n = 1'b0;
      repeat ($urandom_range(3, 1)) @(negedge clk);
      sched[0].delete();
      sched[1].delete();
      first = seq_t'($urandom_range(8));
      packets = $urandom_range(SEQ_SPACE - 12, 8);
      fault_pct = $urandom_range(30, 5);
      skew = $urandom_range(30);
      gap_window <= 24'($urandom_range(40));
      line_free[0] = cycle;
      line_free[1] = cycle;
      line_free[$urandom_range(1)] += skew;
      line_fid[0] = line_frame_id_t'($urandom);
      line_fid[1] = line_frame_id_t'($urandom);
      plan_line(0, first, packets, fault_pct);
      plan_line(1, first, packets, fault_pct);
      stop = ((line_free[0] > line_free[1]) ? line_free[0] : line_free[1]) + 80;
      if ($urandom_range(3) == 0) stop = cycle + $urandom_range(stop - cycle);
      rst_n = 1'b1;
      while (cycle < stop) @(posedge clk);
    end
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(posedge clk);

    passed = 0;
    failed = 0;
    if (report(
            "small",
            small_counts,
            u_small_props.errors +
                   u_small.g_line[0].u_standby.u_standby_props.errors +
                   u_small.g_line[1].u_standby.u_standby_props.errors
        )) begin
      passed++;
    end else begin
      failed++;
    end
    if (report(
            "production",
            full_counts,
            u_full_props.errors +
                   u_full.g_line[0].u_standby.u_standby_props.errors +
                   u_full.g_line[1].u_standby.u_standby_props.errors
        )) begin
      passed++;
    end else begin
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_arbiter_props: failures");
    $finish;
  end

  always @(posedge clk) cycle <= cycle + 1;

endmodule

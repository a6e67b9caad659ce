// Forwarder invariants, bound into ut_feed_arbiter. They hold in every
// reachable state and let the induction in the proofs close.
module ut_arbiter_lemmas
  import ut_pkg::*;
#(
    parameter int unsigned LEN_W = 9
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_normal,
    input logic             i_exp_known,
    input seq_t             i_exp,
    input logic [      1:0] i_fwd,
    input logic             i_fwd_line,
    input logic             i_replay_body,
    input logic [LEN_W-1:0] i_replay_offset,
    input logic             i_read_inflight,
    input logic             i_loss_pending,

    // Queue head of the forwarded line
    input logic             i_head_empty,
    input seq_t             i_head_seq,
    input logic [LEN_W-1:0] i_head_len
);

  // Forwarder encoding: idle 0, live 1, replay 2
  logic live;
  logic replay;

  assign live   = (i_fwd == 2'd1);
  assign replay = (i_fwd == 2'd2);

`ifdef FORMAL
  l_fwd_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fwd != 2'd3);

  l_normal_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_normal && !i_exp_known));

  l_live_normal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(live && !i_normal));

  l_replay_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(replay && (i_head_empty || !i_exp_known || (i_head_seq != i_exp))));

  l_replay_offset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(replay && ((i_replay_offset > i_head_len) ||
        (!i_replay_body && ((i_replay_offset != '0) || i_read_inflight)))));

  l_read_inflight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_read_inflight && (!replay || (i_replay_offset == '0))));

  l_idle_offset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(!replay && (i_replay_offset != '0)));

  l_loss_before_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_loss_pending && (!replay || i_replay_body)));
`else
  // Failures are counted for the testbench summary
  int unsigned errors = 0;

  l_fwd_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fwd != 2'd3)
  else begin
    errors++;
    $error("ut_arbiter_lemmas: illegal forwarder state");
  end

  l_normal_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_normal |-> i_exp_known)
  else begin
    errors++;
    $error("ut_arbiter_lemmas: normal mode without an expected sequence");
  end

  l_live_normal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live |-> i_normal)
  else begin
    errors++;
    $error("ut_arbiter_lemmas: live packet while resynchronising");
  end

  l_replay_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      replay |-> (!i_head_empty && i_exp_known && (i_head_seq == i_exp)))
  else begin
    errors++;
    $error("ut_arbiter_lemmas: replayed head is not the expected packet");
  end

  l_replay_offset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      replay |-> ((i_replay_offset <= i_head_len) &&
                  (i_replay_body || ((i_replay_offset == '0) && !i_read_inflight))))
  else begin
    errors++;
    $error("ut_arbiter_lemmas: replay offset out of step");
  end

  l_read_inflight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_inflight |-> (replay && (i_replay_offset != '0)))
  else begin
    errors++;
    $error("ut_arbiter_lemmas: read in flight outside a replay");
  end

  l_idle_offset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !replay |-> (i_replay_offset == '0))
  else begin
    errors++;
    $error("ut_arbiter_lemmas: replay offset left over outside a replay");
  end

  l_loss_before_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_loss_pending |-> (replay && !i_replay_body))
  else begin
    errors++;
    $error("ut_arbiter_lemmas: loss pending after the replay started");
  end
`endif

endmodule

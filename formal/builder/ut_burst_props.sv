// Burst properties of the order builder, on its order port and burst state
module ut_burst_props
  import ut_pkg::*;
#(
    // With BASKET_FROM_ID set, a group is a basket when bit 0 of its order
    // ID is set, which the harness assumes of every decision, and the
    // builder's own flag is not read
    parameter bit BASKET_FROM_ID = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Order port
    input logic             i_ord_valid,
    input logic             i_ord_ready,
    input logic [ORD_W-1:0] i_ord_data,
    input logic             i_ord_last,
    input logic             i_ord_abort,

    // Kill switch
    input logic i_kill,

    // Burst state (B_IDLE 0, B_HOLD 1, B_RELEASE 2, B_LEG_B 3), reset flush,
    // held beat, a basket's leg b and the frame of the open burst
    input logic      [      1:0] i_state,
    input logic                  i_flush,
    input logic      [ORD_W-1:0] i_hold,
    input logic      [ORD_W-1:0] i_leg_b,
    input frame_id_t             i_burst_frame,

    // A group's first beat loaded, and whether its decision is a basket
    input logic i_start,
    input logic i_start_basket,

    // Pairs of a good burst at its take, and the builder's pair sets of the
    // open burst and of the good burst waiting for its take
    input logic                 i_sent_valid,
    input logic [NUM_PAIRS-1:0] i_sent_pairs,
    input logic [NUM_PAIRS-1:0] i_open_pairs,
    input logic                 i_sent_wait
);

  // Record fields of the beat on the port and of the held beat
  order_id_t beat_order;
  logic [7:0] beat_leg;
  frame_id_t beat_frame;
  pair_t beat_pair;
  order_id_t hold_order;
  logic [7:0] hold_leg;
  frame_id_t hold_frame;
  order_id_t leg_b_order;
  logic [7:0] leg_b_leg;
  frame_id_t leg_b_frame;

  assign beat_order = i_ord_data[0+:ORDER_ID_W];
  assign beat_leg = i_ord_data[32+:8];
  assign beat_frame = i_ord_data[272+:FRAME_ID_W];
  assign beat_pair = i_ord_data[160+:PAIR_W];
  assign hold_order = i_hold[0+:ORDER_ID_W];
  assign hold_leg = i_hold[32+:8];
  assign hold_frame = i_hold[272+:FRAME_ID_W];
  assign leg_b_order = i_leg_b[0+:ORDER_ID_W];
  assign leg_b_leg = i_leg_b[32+:8];
  assign leg_b_frame = i_leg_b[272+:FRAME_ID_W];

  // Beat decode
  logic take;
  logic leg_a;
  logic cut;

  assign take  = i_ord_valid && i_ord_ready;
  assign leg_a = (beat_leg == 8'd0);
  assign cut   = i_ord_last && i_ord_abort && (i_ord_data == '0);

  // Leg count of the latest group whose first beat was loaded. Its first
  // beat stays on the port until taken, and no other group starts meanwhile.
  logic start_basket_r;
  logic port_basket;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_basket_r <= 1'b0;
    end else if (i_start) begin
      start_basket_r <= i_start_basket;
    end
  end

  assign port_basket = BASKET_FROM_ID ? beat_order[0] : start_basket_r;

  // Port monitors, updated by every beat taken. legs_due_r counts the legs
  // of the open group still to be taken, and next_leg_r names the next one.
  logic flush_due_r;
  logic open_r;
  logic [1:0] legs_due_r;
  logic [1:0] next_leg_r;
  order_id_t group_r;
  frame_id_t frame_r;
  logic stall_r;
  logic kill_r;
  logic [ORD_W-1:0] stall_data_r;
  logic stall_last_r;
  logic stall_abort_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_due_r <= 1'b1;
      open_r <= 1'b0;
      legs_due_r <= '0;
      next_leg_r <= '0;
      group_r <= '0;
      frame_r <= '0;
      stall_r <= 1'b0;
    end else begin
      if (take) begin
        flush_due_r <= 1'b0;
        open_r <= !i_ord_last;
        if (cut || i_ord_last) begin
          legs_due_r <= '0;
        end else if (legs_due_r == '0) begin
          legs_due_r <= port_basket ? 2'd2 : 2'd1;
          next_leg_r <= 2'd1;
          group_r <= beat_order;
        end else begin
          legs_due_r <= legs_due_r - 1'b1;
          next_leg_r <= next_leg_r + 1'b1;
        end
        if (!open_r) begin
          frame_r <= beat_frame;
        end
      end
      stall_r <= i_ord_valid && !i_ord_ready;
    end
    kill_r <= i_kill;
  end

  // Pairs of the groups whose first beat was taken in the open burst, and
  // those of a good burst whose last beat was taken in the previous cycle
  logic [NUM_PAIRS-1:0] pairs_r;
  logic due_r;
  logic [NUM_PAIRS-1:0] due_pairs_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pairs_r <= '0;
      due_r   <= 1'b0;
    end else begin
      if (take && i_ord_last) begin
        pairs_r <= '0;
      end else if (take && leg_a) begin
        pairs_r[beat_pair] <= 1'b1;
      end
      due_r <= take && i_ord_last && !i_ord_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    due_pairs_r <= pairs_r;
  end

  always_ff @(posedge i_clk) begin
    stall_data_r  <= i_ord_data;
    stall_last_r  <= i_ord_last;
    stall_abort_r <= i_ord_abort;
  end

  logic in_group;

  assign in_group = (legs_due_r != '0);

  // Beat shapes and burst states
  logic first_of_group;
  logic next_of_group;
  logic final_of_group;
  logic in_burst_frame;
  logic port_changed;
  logic idle_state;
  logic hold_state;
  logic release_state;
  logic leg_b_state;

  assign first_of_group = leg_a && !i_ord_last;
  assign next_of_group = in_group && (beat_leg == 8'(next_leg_r)) && (beat_order == group_r);
  assign final_of_group = next_of_group && (legs_due_r == 2'd1);
  assign in_burst_frame = (beat_frame == frame_r);
  assign port_changed = !i_ord_valid || (i_ord_data != stall_data_r) ||
      (i_ord_last != stall_last_r) || (i_ord_abort != stall_abort_r);
  assign idle_state = (i_state == 2'd0);
  assign hold_state = (i_state == 2'd1);
  assign release_state = (i_state == 2'd2);
  assign leg_b_state = (i_state == 2'd3);

  // What each burst state leaves on the port. In B_LEG_B a basket's first
  // beat is on the port and leg b waits. In B_HOLD the beat before the held
  // one is on the port or taken, and the held beat is the group's last leg
  // (b for a pair, c for a basket). In B_RELEASE the held beat is on the port
  // or taken. In B_IDLE the port holds a burst's last beat or nothing of an
  // open burst.
  logic hold_fixed;
  logic hold_first_waits;
  logic hold_before_waits;
  logic hold_before_taken;
  logic leg_b_fixed;
  logic release_waits;
  logic idle_last_waits;

  assign hold_fixed = !i_flush && !flush_due_r &&
      ((hold_leg == 8'd1) || (hold_leg == 8'd2)) && (hold_frame == i_burst_frame) &&
      (!open_r || (frame_r == i_burst_frame)) &&
      (!BASKET_FROM_ID || (hold_leg == (hold_order[0] ? 8'd2 : 8'd1)));
  assign hold_first_waits = first_of_group && !i_ord_abort && (beat_order == hold_order) &&
      (beat_frame == i_burst_frame) && !in_group;
  assign hold_before_waits = (hold_leg == 8'd1) ?
      (hold_first_waits && !port_basket) :
      (next_of_group && (legs_due_r == 2'd2) && (next_leg_r == 2'd1) && !i_ord_last &&
       !i_ord_abort && (beat_order == hold_order) && (beat_frame == i_burst_frame));
  assign hold_before_taken = (legs_due_r == 2'd1) && (8'(next_leg_r) == hold_leg) && open_r &&
      (group_r == hold_order);
  assign leg_b_fixed = !i_flush && !flush_due_r && (hold_leg == 8'd2) &&
      (hold_frame == i_burst_frame) && (!open_r || (frame_r == i_burst_frame)) &&
      (leg_b_leg == 8'd1) && (leg_b_order == hold_order) && (leg_b_frame == i_burst_frame) &&
      i_ord_valid && hold_first_waits && port_basket;
  assign release_waits = final_of_group && !i_ord_last && !i_ord_abort &&
      (beat_frame == i_burst_frame);
  assign idle_last_waits = i_ord_last &&
      (cut ? open_r : (final_of_group && open_r && in_burst_frame));

  // The builder's pair sets. An open burst holds the pairs of the first
  // beats taken and of a first beat still on the port. A good burst waiting
  // for its take holds all of its pairs, and its last beat is the only good
  // last beat on the port.
  logic [NUM_PAIRS-1:0] port_pair;
  logic open_pairs_kept;
  logic sent_wait_kept;

  always_comb begin
    port_pair = '0;
    if (i_ord_valid && first_of_group && !i_ord_abort) begin
      port_pair[beat_pair] = 1'b1;
    end
  end

  assign open_pairs_kept = (open_r || (pairs_r == '0)) &&
      (idle_state ? (i_open_pairs == '0) : (i_open_pairs == (pairs_r | port_pair)));
  assign sent_wait_kept = (i_sent_wait == (i_ord_valid && i_ord_last && !i_ord_abort)) &&
      (!i_sent_wait || (idle_state && !i_flush && (i_sent_pairs == pairs_r)));

`ifdef FORMAL
  // One-expression forms for the proof, shared with the first-cycle
  // assumption of the bounded runs
  logic ok_flush_first;
  logic ok_abort_last;
  logic ok_abort_open;
  logic ok_group_order;
  logic ok_one_frame;
  logic ok_port_hold;
  logic ok_kill_cut;
  logic ok_idle_closed;
  logic ok_sent_pairs;
  logic ok_sent_at_take;
  logic ok_flushing;
  logic ok_flushed;
  logic ok_hold;
  logic ok_leg_b;
  logic ok_release;
  logic ok_idle;
  logic state_ok;

  assign ok_flush_first = !(take && flush_due_r && !cut);
  assign ok_abort_last = !(i_ord_valid && i_ord_abort && !i_ord_last);
  assign ok_abort_open = !(take && i_ord_abort && !open_r && !flush_due_r);
  assign ok_group_order = !(take && !cut &&
      (in_group ? !(next_of_group && (!i_ord_last || (legs_due_r == 2'd1))) : !first_of_group));
  assign ok_one_frame = !(take && open_r && !cut && !in_burst_frame);
  assign ok_port_hold = !(stall_r && port_changed);
  assign ok_kill_cut = !(i_ord_valid && !stall_r && kill_r && !cut);
  assign ok_idle_closed = !(idle_state && !i_flush && open_r && !(i_ord_valid && i_ord_last));
  assign ok_sent_pairs = !due_r || (i_sent_valid && (i_sent_pairs == due_pairs_r));
  assign ok_sent_at_take = !(i_sent_valid && !due_r);

  assign ok_flushing = !(i_flush &&
      (i_ord_valid || !flush_due_r || !idle_state || open_r || in_group));
  assign ok_flushed = !(!i_flush && flush_due_r &&
      !(i_ord_valid && cut && idle_state && !open_r && !in_group));
  assign ok_hold = !hold_state ||
      (hold_fixed && (i_ord_valid ? hold_before_waits : hold_before_taken));
  assign ok_leg_b = !leg_b_state || leg_b_fixed;
  assign ok_release = !release_state || (!i_flush && !flush_due_r && open_r &&
      (frame_r == i_burst_frame) && (i_ord_valid ? release_waits : !in_group));
  assign ok_idle = !(idle_state && !i_flush && !flush_due_r) ||
      (i_ord_valid ? idle_last_waits : (!open_r && !in_group));

  assign state_ok = ok_flush_first && ok_abort_last && ok_abort_open && ok_group_order &&
      ok_one_frame && ok_port_hold && ok_kill_cut && ok_idle_closed && ok_sent_pairs && ok_sent_at_take &&
      ok_flushing && ok_flushed && ok_hold && ok_leg_b && ok_release && ok_idle &&
      open_pairs_kept && sent_wait_kept;

  b_flush_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_flush_first);

  b_abort_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_abort_last);

  b_abort_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_abort_open);

  b_group_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_group_order);

  b_one_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_one_frame);

  b_port_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_port_hold);

  b_kill_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_kill_cut);

  b_idle_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_idle_closed);

  b_sent_pairs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_sent_pairs);

  b_sent_at_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_sent_at_take);

  // Lemmas
  g_flushing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_flushing);

  g_flushed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_flushed);

  g_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_hold);

  g_leg_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_leg_b);

  g_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_release);

  g_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_idle);

  g_open_pairs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_pairs_kept);

  g_sent_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sent_wait_kept);
`else
  // Concurrent forms for the simulator
  b_flush_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (take && flush_due_r) |-> cut)
  else $error("ut_burst_props: first beat after reset is not the flush beat");

  b_abort_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_ord_valid && i_ord_abort) |-> i_ord_last)
  else $error("ut_burst_props: abort without last");

  b_abort_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (take && i_ord_abort && !flush_due_r) |-> open_r)
  else $error("ut_burst_props: abort after the burst's last beat was taken");

  b_group_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (take && !cut) |->
      (in_group ? (next_of_group && (!i_ord_last || (legs_due_r == 2'd1))) : first_of_group))
  else
    $error("ut_burst_props: beat out of group order (leg %0d, order ID %h)", beat_leg, beat_order);

  b_one_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (take && open_r && !cut) |-> in_burst_frame)
  else $error("ut_burst_props: frame %0d in the burst of frame %0d", beat_frame, frame_r);

  b_port_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_ord_valid && !i_ord_ready) |=> !port_changed)
  else $error("ut_burst_props: beat changed before it was taken");

  b_kill_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_ord_valid && !stall_r && kill_r) |-> cut)
  else $error("ut_burst_props: a beat other than the cut loaded under kill");

  b_idle_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (idle_state && !i_flush && open_r) |-> (i_ord_valid && i_ord_last))
  else $error("ut_burst_props: builder idle with the port's burst still open");

  b_sent_pairs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      due_r |-> (i_sent_valid && (i_sent_pairs == due_pairs_r)))
  else
    $error(
        "ut_burst_props: sent pairs %h after the take, the burst's first beats name %h",
        i_sent_pairs,
        due_pairs_r
    );

  b_sent_at_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sent_valid |-> due_r)
  else $error("ut_burst_props: sent pairs without the take of a good last beat");

  // Lemmas
  g_flushing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flush |-> (!i_ord_valid && flush_due_r && idle_state && !open_r && !in_group))
  else $error("ut_burst_props: reset flush out of step with the port");

  g_flushed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_flush && flush_due_r) |-> (i_ord_valid && cut && idle_state && !open_r && !in_group))
  else $error("ut_burst_props: flush beat out of step with the port");

  g_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold_state |-> (hold_fixed && (i_ord_valid ? hold_before_waits : hold_before_taken)))
  else $error("ut_burst_props: held beat out of step with the port");

  g_leg_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leg_b_state |-> leg_b_fixed)
  else $error("ut_burst_props: basket's leg b out of step with the port");

  g_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_state |-> (!i_flush && !flush_due_r && open_r && (frame_r == i_burst_frame) &&
      (i_ord_valid ? release_waits : !in_group)))
  else $error("ut_burst_props: released beat out of step with the port");

  g_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (idle_state && !i_flush && !flush_due_r) |->
      (i_ord_valid ? idle_last_waits : (!open_r && !in_group)))
  else $error("ut_burst_props: idle builder out of step with the port");

  g_open_pairs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_pairs_kept)
  else $error("ut_burst_props: open burst's pairs out of step with its first beats");

  g_sent_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sent_wait_kept)
  else $error("ut_burst_props: good burst's pairs out of step with the port");
`endif

endmodule

// Cooldown and pending-timeout scan of the pair FSM. A pointer visits one
// pair a cycle; the visit reads the pair's cooldown and timer start from
// RAM, and a cycle later judges the pair from its flags, which the FSM
// shows for the visited pair. The FSM applies the three results to its
// pair flops.
module ut_fsm_scan
  import ut_pkg::*;
  import ut_decision_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_walk_done,

    // Cooldown of each decision, written in its S1 cycle
    input logic                   i_cd_wen,
    input pair_t                  i_cd_pair,
    input logic  [COOLDOWN_W-1:0] i_cd,

    input logic [23:0] i_pend_timeout,

    // Visited pair and its flags
    output pair_t      o_pair,
    input  fsm_state_e i_st,
    input  logic       i_sent,
    input  logic       i_timed_out,
    input  logic       i_armed,

    // Results of the visit
    output logic o_arm,
    output logic o_cool_done,
    output logic o_timeout
);

  // Time base
  logic [TIMER_W-1:0] now_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
    end else begin
      now_r <= now_r + 1'b1;
    end
  end

  // Pointer and reads
  pair_t ptr_r;
  logic [COOLDOWN_W-1:0] cd_rdata;
  logic [TIMER_W-1:0] timer_rdata;

  ut_ram_1r1w #(
      .DEPTH(NUM_PAIRS),
      .WIDTH(COOLDOWN_W)
  ) u_cooldown_ram (
      .i_clk  (i_clk),
      .i_wen  (i_cd_wen && i_rst_n),
      .i_waddr(i_cd_pair),
      .i_wdata(i_cd),
      .i_ren  (i_rst_n),
      .i_raddr(ptr_r),
      .o_rdata(cd_rdata)
  );

  ut_ram_1r1w #(
      .DEPTH(NUM_PAIRS),
      .WIDTH(TIMER_W)
  ) u_timer_ram (
      .i_clk  (i_clk),
      .i_wen  (o_arm && i_rst_n),
      .i_waddr(o_pair),
      .i_wdata(now_r),
      .i_ren  (i_rst_n),
      .i_raddr(ptr_r),
      .o_rdata(timer_rdata)
  );

  logic visit_valid_r;
  pair_t visit_pair_r;
  logic cd_fwd_r;
  logic [COOLDOWN_W-1:0] cd_fwd_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r <= '0;
      visit_valid_r <= 1'b0;
    end else begin
      ptr_r <= ptr_r + 1'b1;
      visit_valid_r <= i_walk_done;
    end
  end

  // A cooldown written in the cycle of the read is taken from the write
  always_ff @(posedge i_clk) begin
    visit_pair_r  <= ptr_r;
    cd_fwd_r      <= i_cd_wen && i_cd_pair == ptr_r;
    cd_fwd_data_r <= i_cd;
  end

  assign o_pair = visit_pair_r;

  // Judge the visited pair
  logic [COOLDOWN_W-1:0] cooldown;
  logic [TIMER_W-1:0] elapsed;
  logic cool;
  logic pend;

  always_comb begin
    cooldown = cd_fwd_r ? cd_fwd_data_r : cd_rdata;
    elapsed = now_r - timer_rdata;
    cool = i_st == FS_COOLDOWN;
    pend = i_st == FS_PENDING && i_sent && !i_timed_out;
    o_arm = visit_valid_r && (cool || pend) && !i_armed;
    o_cool_done = visit_valid_r && cool &&
                  (i_armed ? elapsed >= TIMER_W'(cooldown) : cooldown == '0);
    o_timeout = visit_valid_r && pend && i_armed && i_pend_timeout != '0 &&
                elapsed >= TIMER_W'(i_pend_timeout);
  end

`ifndef SYNTHESIS
  // The timer RAM returns X for a read of the address written in that cycle
  a_timer_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_arm |-> o_pair != ptr_r)
  else $error("ut_fsm_scan: timer written at the address being read");
`endif

endmodule

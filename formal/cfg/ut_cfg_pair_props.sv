// Bank select properties of the pair tables: a select flips only at its
// stage's commit pulse, a commit switches the same entries in every table,
// and a stage read never meets a table write. The global risk values switch
// with the bucket table, at the limit pulse, to what the shadow held.
module ut_cfg_pair_props
  import ut_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Commit outstanding per table and the pulses that flip the tables, in
    // stage order (fan-out, estimator, comparators, pair FSM, buckets)
    input logic [4:0] i_out,
    input logic [4:0] i_flip,

    // Table state
    input logic [4:0][NUM_PAIRS-1:0] i_sel,
    input logic [4:0][NUM_PAIRS-1:0] i_pend,
    input logic                      i_idle,
    input logic                      i_init_done,
    input logic [4:0]                i_collide,

    // Active global risk values and their shadow
    input risk_global_cfg_t i_gcfg,
    input risk_global_cfg_t i_gcfg_shadow
);

  localparam int unsigned TABLES = 5;

  // One cycle back
  logic [TABLES-1:0][NUM_PAIRS-1:0] sel_q_r;
  logic [TABLES-1:0][NUM_PAIRS-1:0] pend_q_r;
  logic [TABLES-1:0] flip_q_r;
  logic [TABLES-1:0] out_q_r;
  risk_global_cfg_t gcfg_q_r;
  risk_global_cfg_t shadow_q_r;
  logic running_r;

  always_ff @(posedge i_clk) begin
    sel_q_r    <= i_sel;
    pend_q_r   <= i_pend;
    flip_q_r   <= i_flip;
    out_q_r    <= i_out;
    gcfg_q_r   <= i_gcfg;
    shadow_q_r <= i_gcfg_shadow;
    running_r  <= i_rst_n;
  end

  // Neighbouring tables: equal while both wait or both are done, and a
  // table that is done holds the switched selects of one that waits
  logic [TABLES-2:0] banks_ok;

  always_comb begin
    for (int t = 0; t < TABLES - 1; t++) begin
      if (i_out[t] == i_out[t+1]) begin
        banks_ok[t] = (i_sel[t] == i_sel[t+1]) && (i_pend[t] == i_pend[t+1]);
      end else begin
        banks_ok[t] = !i_out[t] && (i_sel[t] == (i_sel[t+1] ^ i_pend[t+1])) && (i_pend[t] == '0);
      end
    end
  end

  // Per-table checks, one bit a table
  logic [TABLES-1:0] select_moved;
  logic [TABLES-1:0] pending_moved;
  logic select_split;
  logic global_moved;
  logic global_missed;

  always_comb begin
    for (int t = 0; t < TABLES; t++) begin
      select_moved[t]  = running_r && !flip_q_r[t] && (i_sel[t] != sel_q_r[t]);
      pending_moved[t] = running_r && out_q_r[t] && !flip_q_r[t] && (i_pend[t] != pend_q_r[t]);
    end
    select_split = (i_out == '0) && ((i_sel[1] != i_sel[0]) || (i_sel[2] != i_sel[0]) ||
                                     (i_sel[3] != i_sel[0]) || (i_sel[4] != i_sel[0]));
    global_moved = running_r && !flip_q_r[4] && (i_gcfg != gcfg_q_r);
    global_missed = running_r && flip_q_r[4] && (i_gcfg != shadow_q_r);
  end

`ifdef FORMAL
  c_select_at_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) select_moved == '0);

  c_pending_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_moved == '0);

  c_select_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !select_split);

  c_read_write_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_init_done && (i_collide != '0)));

  c_global_at_limit_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !global_moved && !global_missed);

  // Lemmas
  h_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) banks_ok == '1);

  h_idle_in_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !((i_out != '0) && !i_idle));
`else
  c_select_at_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) select_moved == '0)
  else $error("ut_cfg_pair_props: bank select moved without its stage's pulse");

  c_pending_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_moved == '0)
  else $error("ut_cfg_pair_props: pending entries changed while a commit was outstanding");

  c_select_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_out == '0) |-> !select_split)
  else $error("ut_cfg_pair_props: tables disagree on the active bank after a commit");

  c_read_write_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_init_done |-> (i_collide == '0))
  else $error("ut_cfg_pair_props: stage read and table write of one word in one cycle");

  c_global_at_limit_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !global_moved && !global_missed)
  else $error("ut_cfg_pair_props: global risk values switched away from the limit pulse");

  // Lemmas
  h_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) banks_ok == '1)
  else $error("ut_cfg_pair_props: tables out of step during a commit");

  h_idle_in_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_out != '0) |-> i_idle)
  else $error("ut_cfg_pair_props: table access while a commit is outstanding");

  // Activity, so that a run that never commits does not pass quietly
  int unsigned switches = 0;
  int unsigned global_switches = 0;
  int unsigned partial_cycles = 0;

  always_ff @(posedge i_clk) begin
    if (i_rst_n && running_r && flip_q_r[4] && (i_sel[4] != sel_q_r[4])) switches++;
    if (i_rst_n && running_r && flip_q_r[4] && (i_gcfg != gcfg_q_r)) global_switches++;
    if (i_rst_n && (i_out != '0) && (i_out != '1)) partial_cycles++;
  end

  final begin
    $display(
        "ut_cfg_pair_props: %0d switching commits, %0d switching the global risk values, %0d cycles inside a commit",
        switches, global_switches, partial_cycles);
    if (switches == 0) $error("ut_cfg_pair_props: no commit switched an entry");
    if (global_switches == 0)
      $error("ut_cfg_pair_props: no commit switched the global risk values");
  end
`endif

endmodule

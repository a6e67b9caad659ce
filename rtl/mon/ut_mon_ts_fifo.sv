// Timestamping FIFO of one stage: stamps each event at push and delays it to
// its aligned cycle
module ut_mon_ts_fifo
  import ut_pkg::*;
  import ut_mon_pkg::*;
#(
    parameter int unsigned TAP = 1
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  stage_ev_t i_ev,
    input  mts_t      i_now,
    output stage_ev_t o_ev,
    output mts_t      o_ts
);

  localparam int unsigned DEPTH = MAX_TAP - TAP + 1;

  stage_ev_t ev_r[DEPTH];
  mts_t ts_r[DEPTH];

  // Stamp at push, then shift one register a cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < DEPTH; i++) begin
        ev_r[i] <= '0;
      end
    end else begin
      ev_r[0] <= i_ev;
      for (int i = 1; i < DEPTH; i++) begin
        ev_r[i] <= ev_r[i-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    ts_r[0] <= i_now - MTS_W'(TAP);
    for (int i = 1; i < DEPTH; i++) begin
      ts_r[i] <= ts_r[i-1];
    end
  end

  assign o_ev = ev_r[DEPTH-1];
  assign o_ts = ts_r[DEPTH-1];

`ifndef SYNTHESIS
  a_tap_range :
  assert property (@(posedge i_clk) TAP <= MAX_TAP)
  else $error("ut_mon_ts_fifo: tap %0d above MAX_TAP", TAP);

  a_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ev.valid |-> o_ts == i_now - MTS_W'(
      CHK_DELAY))
  else $error("ut_mon_ts_fifo: event leaves away from its aligned cycle");
`endif

endmodule

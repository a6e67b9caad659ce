# Constraints of one unit of the tick-to-trade block, laid out on its own
set clock_period 2778
set clock_port i_clk

create_clock -name core_clk -period $clock_period [get_ports $clock_port]

# Port delays refer to a virtual copy of the clock, which the layout gives the
# latency of the unit's clock tree, because the neighbouring units sit on the
# same tree
create_clock -name core_vclk -period $clock_period

# Boundary budget. A path from a register in one unit to a register in its
# neighbour gets 45 % of the period in the sending unit, 10 % for the route
# between the two and 45 % in the receiving unit. The two unit shares are
# equal because the units both drive outputs from logic (read muxes, valid
# gating) and take inputs into logic, and no side is known to be lighter.
set unit_share [expr {0.45 * $clock_period}]
set route_share [expr {0.10 * $clock_period}]

# Hold budget. An output must not change until 30 ps after the clock edge, so
# that the receiving unit can take its inputs as stable until then.
set hold_share 30

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

if {[llength [all_registers]] > 0} {
  # A unit with registers: inputs arrive after the sending unit's share and the
  # route, and outputs must leave room for the route and the receiving share
  set input_max [expr {$unit_share + $route_share}]
  set output_max [expr {$route_share + $unit_share}]
} else {
  # A unit without registers is glue between two units and lies within the
  # route's share: its inputs come at the end of the sending share and its
  # outputs are due before the receiving share starts
  set input_max $unit_share
  set output_max $unit_share
}

set_input_delay -max $input_max -clock core_vclk $data_inputs
set_input_delay -min $hold_share -clock core_vclk $data_inputs
set_output_delay -max $output_max -clock core_vclk $data_outputs
set_output_delay -min [expr {-$hold_share}] -clock core_vclk $data_outputs

# Ports of the block. A unit port that the top level wires straight to a port
# of the block faces the MAC, the session engine, the log reader or the host
# rather than another unit, so it keeps the budget that the block's own
# constraints give that port (see *Synthesis*, Constraints), and not the split
# between two units. The ports are named unit by unit because names alone do
# not tell them apart: ut_cfg.o_irq is the block's o_irq, ut_pair_fsm.o_irq
# goes to the status unit. This table must follow the top level's wiring.
set block_budgets {
  reset      {input 700 40}
  feed       {input 400 40}
  session    {input 700 40}
  apb_in     {input 1000 40}
  output     {output 700 -20}
  apb_output {output 1000 -20}
}

set block_ports {
  ut_integrity_mon {reset {i_rst_n}}
  ut_cfg {
    reset {i_rst_n}
    apb_in {i_psel i_penable i_pwrite i_paddr i_pwdata i_pstrb i_pprot}
    apb_output {o_prdata o_pready o_pslverr}
    output {o_irq}
  }
  ut_book {reset {i_rst_n}}
  ut_pair_fsm {
    reset {i_rst_n}
    session {i_rpt_valid i_rpt}
    output {o_rpt_ready}
  }
  ut_feed_arbiter {reset {i_rst_n}}
  ut_audit {
    reset {i_rst_n}
    session {i_log_tready}
    output {o_log_tvalid o_log_tdata o_log_tlast}
  }
  ut_risk {reset {i_rst_n}}
  ut_spread_est {reset {i_rst_n}}
  ut_order_builder {
    reset {i_rst_n}
    session {i_ord_ready}
    output {o_ord_valid o_ord_data o_ord_last o_ord_abort}
  }
  ut_inst_lookup {reset {i_rst_n}}
  ut_rx_parser {
    reset {i_rst_n}
    feed {i_valid i_data i_keep i_last i_err}
  }
  ut_event_map {
    reset {i_rst_n}
    session {i_ord_ready}
    output {o_kill}
  }
}

# The router gives the design's name, synthesis a design object
set unit [current_design]
if {![dict exists $block_ports $unit]} {
  set unit [get_name $unit]
}
if {![dict exists $block_ports $unit]} {
  error "ut_unit.sdc: no block ports listed for $unit"
}

dict for {budget names} [dict get $block_ports $unit] {
  lassign [dict get $block_budgets $budget] direction max_delay min_delay
  foreach name $names {
    set port [get_ports -quiet $name]
    if {[llength $port] == 0} {
      error "ut_unit.sdc: $unit has no port $name"
    }
    if {$direction eq "input"} {
      set_input_delay -max $max_delay -clock core_vclk $port
      set_input_delay -min $min_delay -clock core_vclk $port
    } else {
      set_output_delay -max $max_delay -clock core_vclk $port
      set_output_delay -min $min_delay -clock core_vclk $port
    }
  }
}

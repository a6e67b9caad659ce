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

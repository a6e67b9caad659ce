# Urbana-T2T block constraints, one 360 MHz clock
set clock_period 2778
set clock_port i_clk

create_clock -name core_clk -period $clock_period [get_ports $clock_port]

# Port delays refer to a virtual copy of the clock. The neighbours' flops sit
# on the chip's clock tree, so the layout gives this clock the tree's latency;
# against the real clock's source every input would miss hold by the whole
# insertion delay.
create_clock -name core_vclk -period $clock_period

# Every input is launched by a flop in a neighbour, so the earliest arrival
# is a clock-to-output with no logic and a short route
set input_min 40

# The receiving flops may need up to 20 ps more hold than their shortest
# route gives, so outputs must not change until 20 ps after the edge
set output_min -20

# Inputs
# The feed words come straight from the flops of the MAC's clock-crossing FIFO
# and the parser compares them in the same cycle, so they get a short budget
set feed_inputs [get_ports {i_a_* i_b_*}]
set_input_delay -max 400 -clock core_vclk $feed_inputs
set_input_delay -min $input_min -clock core_vclk $feed_inputs

# Session engine ready and reports, and the log reader's ready, leave flops
# in those blocks and cross the floorplan
set session_inputs [get_ports {i_ord_ready i_rpt_* i_log_tready}]
set_input_delay -max 700 -clock core_vclk $session_inputs
set_input_delay -min $input_min -clock core_vclk $session_inputs

# APB is decoded in the host's bridge before it reaches the block
set apb_inputs [get_ports {i_psel i_penable i_pwrite i_paddr* i_pwdata* i_pstrb* i_pprot*}]
set_input_delay -max 1000 -clock core_vclk $apb_inputs
set_input_delay -min $input_min -clock core_vclk $apb_inputs

# Reset leaves the chip's reset synchronizer and is buffered in layout
set_input_delay -max 700 -clock core_vclk [get_ports i_rst_n]
set_input_delay -min $input_min -clock core_vclk [get_ports i_rst_n]

# Outputs
# Order, log and status outputs go to flops in the neighbouring blocks,
# which take a route across the floorplan and their own setup
set_output_delay -max 700 -clock core_vclk [all_outputs]
set_output_delay -min $output_min -clock core_vclk [all_outputs]

# APB read data also passes the host's read mux before its flops
set apb_outputs [get_ports {o_prdata* o_pready o_pslverr}]
set_output_delay -max 1000 -clock core_vclk $apb_outputs
set_output_delay -min $output_min -clock core_vclk $apb_outputs

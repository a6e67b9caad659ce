# Urbana-T2T block constraints, one 360 MHz clock
set clock_period 2778
set clock_port i_clk

create_clock -name core_clk -period $clock_period [get_ports $clock_port]

# Inputs
# The feed words come straight from the flops of the MAC's clock-crossing FIFO
# and the parser compares them in the same cycle, so they get a short budget
set feed_inputs [get_ports {i_a_* i_b_*}]
set_input_delay -max 400 -clock core_clk $feed_inputs
set_input_delay -min 40 -clock core_clk $feed_inputs

# Session engine ready and reports leave its flops and cross the floorplan
set session_inputs [get_ports {i_ord_ready i_rpt_* i_log_tready}]
set_input_delay -max 700 -clock core_clk $session_inputs
set_input_delay -min 40 -clock core_clk $session_inputs

# APB is decoded in the host's bridge before it reaches the block
set apb_inputs [get_ports {i_psel i_penable i_pwrite i_paddr* i_pwdata* i_pstrb* i_pprot*}]
set_input_delay -max 1000 -clock core_clk $apb_inputs
set_input_delay -min 40 -clock core_clk $apb_inputs

# Reset leaves the chip's reset synchronizer and is buffered in layout
set_input_delay -max 700 -clock core_clk [get_ports i_rst_n]
set_input_delay -min 40 -clock core_clk [get_ports i_rst_n]

# Outputs
# Order, log and status outputs go to flops in the neighbouring blocks,
# which take a route across the floorplan and their own setup
set_output_delay -max 700 -clock core_clk [all_outputs]
set_output_delay -min -20 -clock core_clk [all_outputs]

# APB read data passes the host's read mux before its flops
set_output_delay -max 1000 -clock core_clk [get_ports {o_prdata* o_pready o_pslverr}]
set_output_delay -min -20 -clock core_clk [get_ports {o_prdata* o_pready o_pslverr}]

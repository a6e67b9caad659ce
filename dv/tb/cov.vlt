`verilator_config
// Coverage counts the RTL only, so the testbench and the model carry no
// counters, which keeps the coverage builds smaller and their runs faster
coverage_off -file "dv/*"

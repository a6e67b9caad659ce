`verilator_config
// The shared package defines encodings for every unit and for software; a
// build that leaves some constants unused is not a fault
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/ut_pkg.sv"

// The decision log is not built yet, so its ready input is not read
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ut_t2t_top.sv" -match "*i_log_tready*"

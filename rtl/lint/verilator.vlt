`verilator_config
// The shared package defines encodings for every unit and for software; a
// build that leaves some constants unused is not a fault
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/ut_pkg.sv"

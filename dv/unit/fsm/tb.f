../../../rtl/pkg/ut_pkg.sv
../../../rtl/common/ut_fifo.sv
../../../rtl/common/ut_mult.sv
../../../rtl/common/ut_ram_1r1w.sv
../../../rtl/decision/ut_decision_pkg.sv
../../../rtl/decision/ut_fsm_pkg.sv
../../../rtl/decision/ut_fsm_hedge.sv
../../../rtl/decision/ut_fsm_reports.sv
../../../rtl/decision/ut_fsm_scan.sv
../../../rtl/decision/ut_fsm_release_pick.sv
../../../rtl/decision/ut_fsm_store.sv
../../../rtl/decision/ut_fsm_entries.sv
../../../rtl/decision/ut_pair_fsm.sv
tb_fsm.sv

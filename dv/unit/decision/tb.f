../../../rtl/pkg/ut_pkg.sv
../../../rtl/common/ut_fifo.sv
../../../rtl/common/ut_tag_hold.sv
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
../../../rtl/decision/ut_risk_buckets.sv
../../../rtl/decision/ut_risk_totals.sv
../../../rtl/decision/ut_risk_undo.sv
../../../rtl/decision/ut_risk_engine.sv
../../../rtl/decision/ut_risk_queue.sv
../../../rtl/decision/ut_risk.sv
../../../rtl/decision/ut_bld_pkg.sv
../../../rtl/decision/ut_bld_id_fifo.sv
../../../rtl/decision/ut_order_builder.sv
tb_decision.sv

../../../rtl/pkg/ut_pkg.sv
../../../rtl/common/ut_fifo.sv
../../../rtl/common/ut_ram_1r1w.sv
../../../rtl/decision/ut_decision_pkg.sv
../../../rtl/decision/ut_risk_queue.sv
../../../rtl/decision/ut_risk_buckets.sv
../../../rtl/decision/ut_risk_totals.sv
../../../rtl/decision/ut_risk_undo.sv
../../../rtl/decision/ut_risk_engine.sv
../../../rtl/decision/ut_risk.sv
tb_risk.sv

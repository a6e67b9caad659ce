../../../rtl/pkg/ut_pkg.sv
../../../rtl/mon/ut_mon_pkg.sv
../../../rtl/mon/ut_mon_ts_fifo.sv
../../../rtl/mon/ut_mon_bank.sv
../../../rtl/mon/ut_integrity_mon.sv
../../../rtl/common/ut_fifo.sv
../../../rtl/common/ut_tag_hold.sv
../../../rtl/common/ut_ram_1r1w.sv
../../../rtl/decision/ut_decision_pkg.sv
../../../rtl/decision/ut_bld_pkg.sv
../../../rtl/decision/ut_bld_id_fifo.sv
../../../rtl/decision/ut_order_builder.sv
mon_model.sv
tb_mon.sv

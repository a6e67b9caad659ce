../../../rtl/pkg/ut_pkg.sv
../../../rtl/common/ut_fifo.sv
../../../rtl/common/ut_tag_hold.sv
../../../rtl/common/ut_ram_1r1w.sv
../../../rtl/decision/ut_decision_pkg.sv
../../../rtl/decision/ut_bld_pkg.sv
../../../rtl/decision/ut_bld_id_fifo.sv
../../../rtl/decision/ut_order_builder.sv
../../../formal/builder/ut_burst_props.sv
../../../formal/builder/ut_burst_binds.sv
tb_builder.sv

../../../rtl/pkg/ut_pkg.sv
../../../rtl/common/ut_ram_1r1w.sv
../../../rtl/ingress/ut_arb_pkg.sv
../../../rtl/ingress/ut_standby_buffer.sv
../../../rtl/ingress/ut_feed_arbiter.sv
arbiter_model.sv
tb_arbiter.sv

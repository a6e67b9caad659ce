../../../rtl/pkg/ut_pkg.sv
../../../rtl/common/ut_ram_1r1w.sv
../../../rtl/ingress/ut_arb_pkg.sv
../../../rtl/ingress/ut_standby_buffer.sv
../../../rtl/ingress/ut_feed_arbiter.sv
../../../formal/arbiter/ut_arbiter_props.sv
../../../formal/arbiter/ut_standby_props.sv
../../../formal/arbiter/ut_arbiter_lemmas.sv
../../../formal/arbiter/ut_arbiter_binds.sv
tb_arbiter_props.sv

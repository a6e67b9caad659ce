../../../rtl/pkg/ut_pkg.sv
../../../rtl/common/ut_mult.sv
../../../rtl/common/ut_ram_1r1w.sv
../../../rtl/est/ut_est_pkg.sv
../../../rtl/est/ut_booth_mult.sv
../../../rtl/est/ut_est_merge.sv
../../../rtl/est/ut_est_spread.sv
../../../rtl/est/ut_hyst_cmp.sv
../../../rtl/est/ut_spread_est.sv
tb_booth_mult.sv
tb_est.sv

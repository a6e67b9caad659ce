rtl/est/ut_est_pkg.sv
rtl/est/ut_booth_mult.sv
rtl/est/ut_est_merge.sv
rtl/est/ut_est_spread.sv
rtl/est/ut_hyst_cmp.sv
rtl/est/ut_spread_est.sv

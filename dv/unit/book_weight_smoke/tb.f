../../../rtl/pkg/ut_pkg.sv
../../../rtl/book/ut_book_recip_pkg.sv
../../../rtl/book/ut_book_weight.sv
../../../rtl/book/ut_book_mid.sv
tb_book_weight_smoke.sv

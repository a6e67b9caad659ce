../../../rtl/pkg/ut_pkg.sv
../../../rtl/book/ut_book_recip_pkg.sv
../../../rtl/book/ut_book_weight.sv
../../../rtl/book/ut_book_mid.sv
wmid_ref_pkg.sv
tb_weight.sv

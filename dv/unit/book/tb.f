../../../rtl/pkg/ut_pkg.sv
../../../rtl/common/ut_ram_1p.sv
../../../rtl/common/ut_fifo.sv
../../../rtl/book/ut_book_pkg.sv
../../../rtl/book/ut_book_recip_pkg.sv
../../../rtl/book/ut_book_state.sv
../../../rtl/book/ut_book_fanout.sv
../../../rtl/book/ut_book_weight.sv
../../../rtl/book/ut_book_mid.sv
../../../rtl/book/ut_book_issue.sv
../../../rtl/book/ut_book_tags.sv
../../../rtl/book/ut_book.sv
../weight/wmid_ref_pkg.sv
tb_book.sv

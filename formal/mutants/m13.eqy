# Row 13: the book RAM enable defaults to on
[gold]
read_slang -DSYNTHESIS --blackboxed-module ut_book_state --blackboxed-module ut_book_fanout --blackboxed-module ut_book_issue --blackboxed-module ut_book_tags --blackboxed-module ut_book_weight --blackboxed-module ut_book_mid --top book_read_view {rtl}/pkg/ut_pkg.sv {rtl}/common/ut_ram_1p.sv {rtl}/common/ut_fifo.sv {rtl}/book/ut_book_pkg.sv {rtl}/book/ut_book_recip_pkg.sv {rtl}/book/ut_book_weight.sv {rtl}/book/ut_book_mid.sv {rtl}/book/ut_book_state.sv {rtl}/book/ut_book_fanout.sv {rtl}/book/ut_book_issue.sv {rtl}/book/ut_book_tags.sv {gold_file} {here}/book_read_view.sv
prep -top book_read_view
memory -nomap
flatten

[gate]
read_slang -DSYNTHESIS --blackboxed-module ut_book_state --blackboxed-module ut_book_fanout --blackboxed-module ut_book_issue --blackboxed-module ut_book_tags --blackboxed-module ut_book_weight --blackboxed-module ut_book_mid --top book_read_view {rtl}/pkg/ut_pkg.sv {rtl}/common/ut_ram_1p.sv {rtl}/common/ut_fifo.sv {rtl}/book/ut_book_pkg.sv {rtl}/book/ut_book_recip_pkg.sv {rtl}/book/ut_book_weight.sv {rtl}/book/ut_book_mid.sv {rtl}/book/ut_book_state.sv {rtl}/book/ut_book_fanout.sv {rtl}/book/ut_book_issue.sv {rtl}/book/ut_book_tags.sv {gate_file} {here}/book_read_view.sv
prep -top book_read_view
memory -nomap
flatten

# The RAM control, its read register and the read handshake are compared
# only at the masked read port, and the RAM array stays paired
[match *]
gold-nomatch reset_seen_r
gold-nomatch rd_*
gold-nomatch u_book.ram_*
gold-nomatch u_book.u_ram.g_array.rdata_r
gold-nomatch u_book.u_ram.o_rdata
gold-nomatch u_book.u_ram.i_en
gold-nomatch u_book.u_ram.i_we
gold-nomatch u_book.soft_*
gold-nomatch u_book.o_bk_rd_*

# Every net is proved whole, one partition a net rather than a bit
[collect *]
join *

[strategy sby]
use sby
depth 4
engine abc pdr

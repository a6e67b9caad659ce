# Row 71: the book's leg check loop runs one past leg c, and its submodules are the same in both
[gold]
read_slang -DSYNTHESIS --blackboxed-module ut_book_state --blackboxed-module ut_book_fanout --blackboxed-module ut_book_issue --blackboxed-module ut_book_tags --blackboxed-module ut_book_weight --blackboxed-module ut_book_mid --top ut_book {rtl}/pkg/ut_pkg.sv {rtl}/common/ut_ram_1p.sv {rtl}/common/ut_fifo.sv {rtl}/book/ut_book_pkg.sv {rtl}/book/ut_book_recip_pkg.sv {rtl}/book/ut_book_weight.sv {rtl}/book/ut_book_mid.sv {rtl}/book/ut_book_state.sv {rtl}/book/ut_book_fanout.sv {rtl}/book/ut_book_issue.sv {rtl}/book/ut_book_tags.sv {gold_file}
prep -top ut_book
memory -nomap
flatten

[gate]
read_slang -DSYNTHESIS --blackboxed-module ut_book_state --blackboxed-module ut_book_fanout --blackboxed-module ut_book_issue --blackboxed-module ut_book_tags --blackboxed-module ut_book_weight --blackboxed-module ut_book_mid --top ut_book {rtl}/pkg/ut_pkg.sv {rtl}/common/ut_ram_1p.sv {rtl}/common/ut_fifo.sv {rtl}/book/ut_book_pkg.sv {rtl}/book/ut_book_recip_pkg.sv {rtl}/book/ut_book_weight.sv {rtl}/book/ut_book_mid.sv {rtl}/book/ut_book_state.sv {rtl}/book/ut_book_fanout.sv {rtl}/book/ut_book_issue.sv {rtl}/book/ut_book_tags.sv {gate_file}
prep -top ut_book
memory -nomap
flatten

# Every net is proved whole, one partition a net rather than a bit
[collect *]
join *

[strategy sby]
use sby
depth 4
engine abc pdr

# Row 12: the book's bbo_hit_r reset value
[gold]
read_slang -DSYNTHESIS --blackboxed-module ut_book_state --blackboxed-module ut_book_fanout --blackboxed-module ut_book_issue --blackboxed-module ut_book_tags --blackboxed-module ut_book_weight --blackboxed-module ut_book_mid --top book_protocol {rtl}/pkg/ut_pkg.sv {rtl}/common/ut_ram_1p.sv {rtl}/common/ut_fifo.sv {rtl}/book/ut_book_pkg.sv {rtl}/book/ut_book_recip_pkg.sv {rtl}/book/ut_book_weight.sv {rtl}/book/ut_book_mid.sv {rtl}/book/ut_book_state.sv {rtl}/book/ut_book_fanout.sv {rtl}/book/ut_book_issue.sv {rtl}/book/ut_book_tags.sv {gold_file} {here}/book_protocol.sv
prep -top book_protocol
memory -nomap
flatten

[gate]
read_slang -DSYNTHESIS --blackboxed-module ut_book_state --blackboxed-module ut_book_fanout --blackboxed-module ut_book_issue --blackboxed-module ut_book_tags --blackboxed-module ut_book_weight --blackboxed-module ut_book_mid --top book_protocol {rtl}/pkg/ut_pkg.sv {rtl}/common/ut_ram_1p.sv {rtl}/common/ut_fifo.sv {rtl}/book/ut_book_pkg.sv {rtl}/book/ut_book_recip_pkg.sv {rtl}/book/ut_book_weight.sv {rtl}/book/ut_book_mid.sv {rtl}/book/ut_book_state.sv {rtl}/book/ut_book_fanout.sv {rtl}/book/ut_book_issue.sv {rtl}/book/ut_book_tags.sv {gate_file} {here}/book_protocol.sv
prep -top book_protocol
memory -nomap
flatten

# The hit flag, the token decode and the wrapper's ID flag are compared
# only where the hit flag is used
[match *]
gold-nomatch id_seen_r
gold-nomatch id_token
gold-nomatch ask_token
gold-nomatch tok_valid
gold-nomatch u_book.i_tok_valid
gold-nomatch u_book.tok_*
gold-nomatch u_book.bbo_hit_r

# Every net is proved whole, one partition a net rather than a bit
[collect *]
join *

[strategy sby]
use sby
depth 4
engine abc pdr

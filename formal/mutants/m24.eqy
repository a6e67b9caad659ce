# Row 24: the ID FIFO's head_fresh_r reset value
[gold]
read_slang -DSYNTHESIS --top id_fifo_view {rtl}/pkg/ut_pkg.sv {rtl}/common/ut_ram_1r1w.sv {gold_file} {here}/id_fifo_view.sv
prep -top id_fifo_view
memory -nomap
flatten

[gate]
read_slang -DSYNTHESIS --top id_fifo_view {rtl}/pkg/ut_pkg.sv {rtl}/common/ut_ram_1r1w.sv {gate_file} {here}/id_fifo_view.sv
prep -top id_fifo_view
memory -nomap
flatten

# The head register, its copy and the masked view are compared only at the output
[match *]
gold-nomatch reset_seen_r
gold-nomatch valid
gold-nomatch rdata
gold-nomatch u_fifo.head_*
gold-nomatch u_fifo.o_*

# Every net is proved whole, one partition a net rather than a bit
[collect *]
join *

[strategy sby]
use sby
depth 4
engine abc pdr

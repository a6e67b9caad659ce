# Row 113: the book state's end_valid_r reset value. The flags are mapped at 8 slots and compared
# only at the read ports, from the first reset on, because every flag is defined only after it.
[gold]
read_slang -DSYNTHESIS -DUT_NUM_INSTRUMENTS=8 --top book_state_view {rtl}/pkg/ut_pkg.sv {gold_file} {here}/book_state_view.sv
prep -top book_state_view
memory
flatten

[gate]
read_slang -DSYNTHESIS -DUT_NUM_INSTRUMENTS=8 --top book_state_view {rtl}/pkg/ut_pkg.sv {gate_file} {here}/book_state_view.sv
prep -top book_state_view
memory
flatten

# Only the view is compared
[match *]
gold-nomatch reset_seen_r
gold-nomatch rd_stale
gold-nomatch rd_state
gold-nomatch usable
gold-nomatch u_state.*

# Every net is proved whole, one partition a net rather than a bit
[collect *]
join *

[strategy sby]
use sby
depth 4
engine abc pdr

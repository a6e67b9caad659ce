# Row 81: the bound of the sign correction's loop, at the weighted hedge shape (16 x 45, rounded by 12 bits)
[gold]
read_slang -DSYNTHESIS --top ut_booth_mult {gold_file}
prep -top ut_booth_mult

[gate]
read_slang -DSYNTHESIS --top ut_booth_mult {gate_file}
prep -top ut_booth_mult

[strategy sby]
use sby
depth 4
engine abc pdr

# Row 101: the merge's store loop runs one past leg c, and a write past the last leg changes nothing
[gold]
read_slang -DSYNTHESIS --top ut_est_merge {rtl}/pkg/ut_pkg.sv {rtl}/est/ut_est_pkg.sv {gold_file}
prep -top ut_est_merge

[gate]
read_slang -DSYNTHESIS --top ut_est_merge {rtl}/pkg/ut_pkg.sv {rtl}/est/ut_est_pkg.sv {gate_file}
prep -top ut_est_merge

# Every net is proved whole, one partition a net rather than a bit
[collect *]
join *

[strategy sby]
use sby
depth 4
engine abc pdr

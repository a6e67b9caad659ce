# Row 93: one step past the last entry in the register storage of risk's input queue, whose write there has no target. The storage is mapped to registers so that every entry is a net of its own.
[gold]
read_slang -DSYNTHESIS --top ut_risk_queue {rtl}/pkg/ut_pkg.sv {rtl}/decision/ut_decision_pkg.sv {gold_file} {rtl}/decision/ut_risk_queue.sv
prep -top ut_risk_queue
memory
flatten

[gate]
read_slang -DSYNTHESIS --top ut_risk_queue {rtl}/pkg/ut_pkg.sv {rtl}/decision/ut_decision_pkg.sv {gate_file} {rtl}/decision/ut_risk_queue.sv
prep -top ut_risk_queue
memory
flatten

# Every net is proved whole, one partition a net rather than a bit
[collect *]
join *

[strategy sby]
use sby
depth 4
engine abc pdr

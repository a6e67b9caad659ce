# Row 65: the loop bound of risk's S1 leg records; the RAMs and the submodules are the same in both
[gold]
read_slang -DSYNTHESIS --blackboxed-module ut_ram_1r1w --blackboxed-module ut_risk_queue --blackboxed-module ut_risk_buckets --blackboxed-module ut_risk_totals --blackboxed-module ut_risk_undo --blackboxed-module ut_risk_engine --top ut_risk {rtl}/pkg/ut_pkg.sv {rtl}/common/ut_fifo.sv {rtl}/common/ut_ram_1r1w.sv {rtl}/decision/ut_decision_pkg.sv {rtl}/decision/ut_risk_queue.sv {rtl}/decision/ut_risk_buckets.sv {rtl}/decision/ut_risk_totals.sv {rtl}/decision/ut_risk_undo.sv {rtl}/decision/ut_risk_engine.sv {gold_file}
prep -top ut_risk
memory -nomap
flatten

[gate]
read_slang -DSYNTHESIS --blackboxed-module ut_ram_1r1w --blackboxed-module ut_risk_queue --blackboxed-module ut_risk_buckets --blackboxed-module ut_risk_totals --blackboxed-module ut_risk_undo --blackboxed-module ut_risk_engine --top ut_risk {rtl}/pkg/ut_pkg.sv {rtl}/common/ut_fifo.sv {rtl}/common/ut_ram_1r1w.sv {rtl}/decision/ut_decision_pkg.sv {rtl}/decision/ut_risk_queue.sv {rtl}/decision/ut_risk_buckets.sv {rtl}/decision/ut_risk_totals.sv {rtl}/decision/ut_risk_undo.sv {rtl}/decision/ut_risk_engine.sv {gate_file}
prep -top ut_risk
memory -nomap
flatten

# Every net is proved whole, one partition a net rather than a bit
[collect *]
join *

[strategy sby]
use sby
depth 4
engine abc pdr

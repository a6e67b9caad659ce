# Row 105: leg b's copy of the position store reads in every cycle. The RAMs are kept and mapped to
# registers at 8 slots and 4 pairs, so that S1's read data is a register of both designs.
[gold]
read_slang -DSYNTHESIS -DUT_NUM_INSTRUMENTS=8 -DUT_NUM_PAIRS=4 --blackboxed-module ut_risk_queue --blackboxed-module ut_risk_buckets --blackboxed-module ut_risk_totals --blackboxed-module ut_risk_undo --blackboxed-module ut_risk_engine --top ut_risk {rtl}/pkg/ut_pkg.sv {rtl}/common/ut_fifo.sv {rtl}/common/ut_ram_1r1w.sv {rtl}/decision/ut_decision_pkg.sv {rtl}/decision/ut_risk_queue.sv {rtl}/decision/ut_risk_buckets.sv {rtl}/decision/ut_risk_totals.sv {rtl}/decision/ut_risk_undo.sv {rtl}/decision/ut_risk_engine.sv {gold_file}
prep -top ut_risk
memory
flatten

[gate]
read_slang -DSYNTHESIS -DUT_NUM_INSTRUMENTS=8 -DUT_NUM_PAIRS=4 --blackboxed-module ut_risk_queue --blackboxed-module ut_risk_buckets --blackboxed-module ut_risk_totals --blackboxed-module ut_risk_undo --blackboxed-module ut_risk_engine --top ut_risk {rtl}/pkg/ut_pkg.sv {rtl}/common/ut_fifo.sv {rtl}/common/ut_ram_1r1w.sv {rtl}/decision/ut_decision_pkg.sv {rtl}/decision/ut_risk_queue.sv {rtl}/decision/ut_risk_buckets.sv {rtl}/decision/ut_risk_totals.sv {rtl}/decision/ut_risk_undo.sv {rtl}/decision/ut_risk_engine.sv {gate_file}
prep -top ut_risk
memory
flatten

# The read data of leg b's copy, and the S1 logic that reads it, are
# compared only where S1 uses them
[match *]
gold-nomatch u_pos_ram1.i_ren
gold-nomatch u_pos_ram1.g_array.rdata_r
gold-nomatch u_pos_ram1.o_rdata
gold-nomatch mem_rdata
gold-nomatch rec1
gold-nomatch exposure1
gold-nomatch open1
gold-nomatch close1
gold-nomatch count1
gold-nomatch fail_pos1
gold-nomatch fail_gross1
gold-nomatch counted_qty1
gold-nomatch counted_any1
gold-nomatch reason1
gold-nomatch new1
gold-nomatch s1_dec_r
gold-nomatch s1_dec

# Every net is proved whole, one partition a net rather than a bit
[collect *]
join *

[strategy sby]
use sby
depth 4
engine abc pdr

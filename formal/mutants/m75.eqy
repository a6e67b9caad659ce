# Row 75: the scan reads a pair's armed flag only in COOLDOWN or once sent, and the send, a release and a group's end all clear it, so a decision's value is never seen
[gold]
read_slang -DSYNTHESIS --blackboxed-module ut_fifo --blackboxed-module ut_mult --blackboxed-module ut_fsm_store --blackboxed-module ut_fsm_reports --blackboxed-module ut_fsm_hedge --blackboxed-module ut_fsm_release_pick --top ut_pair_fsm {rtl}/pkg/ut_pkg.sv {rtl}/common/ut_fifo.sv {rtl}/common/ut_mult.sv {rtl}/common/ut_ram_1r1w.sv {rtl}/decision/ut_decision_pkg.sv {rtl}/decision/ut_fsm_pkg.sv {rtl}/decision/ut_fsm_hedge.sv {rtl}/decision/ut_fsm_reports.sv {rtl}/decision/ut_fsm_scan.sv {rtl}/decision/ut_fsm_release_pick.sv {rtl}/decision/ut_fsm_store.sv {gold_file} {rtl}/decision/ut_pair_fsm.sv
prep -top ut_pair_fsm
memory -nomap
flatten

[gate]
read_slang -DSYNTHESIS --blackboxed-module ut_fifo --blackboxed-module ut_mult --blackboxed-module ut_fsm_store --blackboxed-module ut_fsm_reports --blackboxed-module ut_fsm_hedge --blackboxed-module ut_fsm_release_pick --top ut_pair_fsm {rtl}/pkg/ut_pkg.sv {rtl}/common/ut_fifo.sv {rtl}/common/ut_mult.sv {rtl}/common/ut_ram_1r1w.sv {rtl}/decision/ut_decision_pkg.sv {rtl}/decision/ut_fsm_pkg.sv {rtl}/decision/ut_fsm_hedge.sv {rtl}/decision/ut_fsm_reports.sv {rtl}/decision/ut_fsm_scan.sv {rtl}/decision/ut_fsm_release_pick.sv {rtl}/decision/ut_fsm_store.sv {gate_file} {rtl}/decision/ut_pair_fsm.sv
prep -top ut_pair_fsm
memory -nomap
flatten

# The armed flags differ only in PENDING pairs that are not sent. They are
# left unpaired with the state and sent flags and their scan reads, so that
# the solver sees that relation, and are compared at the scan's results.
[match *]
gold-nomatch u_entries.armed_*
gold-nomatch u_entries.st_*
gold-nomatch u_entries.sent_*
gold-nomatch u_entries.o_scan_*
gold-nomatch scan_armed
gold-nomatch scan_st
gold-nomatch scan_sent
gold-nomatch u_scan.i_st
gold-nomatch u_scan.i_sent
gold-nomatch u_scan.i_armed
gold-nomatch u_scan.cool
gold-nomatch u_scan.pend

# Every net is proved whole, one partition a net rather than a bit
[collect *]
join *

[strategy sby]
use sby
depth 4
engine abc pdr

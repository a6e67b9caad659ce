# Row 36: the monitor's bank-entry loop bound; the banks and FIFOs are the same in both
[gold]
read_slang -DSYNTHESIS --blackboxed-module ut_mon_bank --blackboxed-module ut_mon_ts_fifo --top ut_integrity_mon {rtl}/pkg/ut_pkg.sv {rtl}/mon/ut_mon_pkg.sv {rtl}/mon/ut_mon_ts_fifo.sv {rtl}/mon/ut_mon_bank.sv {gold_file}
prep -top ut_integrity_mon
memory -nomap
flatten

[gate]
read_slang -DSYNTHESIS --blackboxed-module ut_mon_bank --blackboxed-module ut_mon_ts_fifo --top ut_integrity_mon {rtl}/pkg/ut_pkg.sv {rtl}/mon/ut_mon_pkg.sv {rtl}/mon/ut_mon_ts_fifo.sv {rtl}/mon/ut_mon_bank.sv {gate_file}
prep -top ut_integrity_mon
memory -nomap
flatten

# Every net is proved whole, one partition a net rather than a bit
[collect *]
join *

[strategy sby]
use sby
depth 4
engine abc pdr

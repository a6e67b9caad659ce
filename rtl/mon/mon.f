rtl/mon/ut_mon_pkg.sv
rtl/mon/ut_mon_ts_fifo.sv
rtl/mon/ut_mon_bank.sv
rtl/mon/ut_integrity_mon.sv

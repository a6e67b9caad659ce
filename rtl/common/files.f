rtl/common/ut_fifo.sv
rtl/common/ut_tag_hold.sv
rtl/common/ut_mult.sv
rtl/common/ut_ram_1p.sv
rtl/common/ut_ram_1r1w.sv

rtl/common/ut_ram_tile_pkg.sv
rtl/common/ut_ram_macro_sp.sv
rtl/common/ut_ram_macro_rf.sv
rtl/common/ut_ram_1p_tiles.sv
rtl/common/ut_ram_1r1w_tiles.sv

../../../rtl/common/ut_fifo.sv
../../../rtl/common/ut_mult.sv
../../../rtl/common/ut_ram_1p.sv
../../../rtl/common/ut_ram_1r1w.sv
../../../rtl/common/ut_ram_tile_pkg.sv
../../../rtl/common/ut_ram_macro_sp.sv
../../../rtl/common/ut_ram_macro_rf.sv
../../../rtl/common/ut_ram_1p_tiles.sv
../../../rtl/common/ut_ram_1r1w_tiles.sv
../../../syn/gl/ut_gl_macros.sv
tb_ram_tiles.sv
tb_common.sv

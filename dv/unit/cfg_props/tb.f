../../../rtl/pkg/ut_pkg.sv
../../../rtl/mon/ut_mon_pkg.sv
../../../rtl/common/ut_ram_1p.sv
../../../rtl/common/ut_ram_1r1w.sv
../../../rtl/cfg/ut_reg_pkg.sv
../../../rtl/cfg/ut_stats.sv
../../../rtl/cfg/ut_cfg_limit.sv
../../../rtl/cfg/ut_cfg_pair.sv
../../../rtl/cfg/ut_cfg_cmd.sv
../../../rtl/cfg/ut_cfg_regs.sv
../../../rtl/cfg/ut_cfg_commit.sv
../../../rtl/cfg/ut_cfg_mon.sv
../../../rtl/cfg/ut_cfg.sv
../../../formal/cfg/ut_cfg_pair_props.sv
../../../formal/cfg/ut_cfg_entry_props.sv
../cfg/cfg_model.sv
../cfg/tb_cfg.sv
tb_cfg_props.sv

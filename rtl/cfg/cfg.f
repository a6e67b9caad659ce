rtl/cfg/ut_reg_pkg.sv
rtl/cfg/ut_stats.sv
rtl/cfg/ut_cfg_limit.sv
rtl/cfg/ut_cfg_pair.sv
rtl/cfg/ut_cfg_cmd.sv
rtl/cfg/ut_cfg_regs.sv
rtl/cfg/ut_cfg_commit.sv
rtl/cfg/ut_cfg_mon.sv
rtl/cfg/ut_cfg.sv

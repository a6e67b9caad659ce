[tasks]
prove
cover
bmc

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16
bmc: mode bmc
bmc: depth 12

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -DFORMAL -DSYNTHESIS --top ut_cfg_pair_formal ut_pkg.sv ut_ram_1r1w.sv ut_ram_1p.sv ut_reg_pkg.sv ut_cfg_commit.sv ut_cfg_pair.sv ut_cfg_pair_props.sv ut_cfg_pair_formal.sv
cover: read_slang -DFORMAL -DSYNTHESIS -DCOVER -DAFTER_INIT --top ut_cfg_pair_formal ut_pkg.sv ut_ram_1r1w.sv ut_ram_1p.sv ut_reg_pkg.sv ut_cfg_commit.sv ut_cfg_pair.sv ut_cfg_pair_props.sv ut_cfg_pair_formal.sv
bmc: read_slang -DFORMAL -DSYNTHESIS -DAFTER_INIT --top ut_cfg_pair_formal ut_pkg.sv ut_ram_1r1w.sv ut_ram_1p.sv ut_reg_pkg.sv ut_cfg_commit.sv ut_cfg_pair.sv ut_cfg_pair_props.sv ut_cfg_pair_formal.sv
prep -top ut_cfg_pair_formal
bmc: select -set keep ut_cfg_pair_formal/u_props.c_*
bmc: chformal -assert -remove ut_cfg_pair_formal/t:$check @keep %d

[files]
../../rtl/pkg/ut_pkg.sv
../../rtl/common/ut_ram_1r1w.sv
../../rtl/common/ut_ram_1p.sv
../../rtl/cfg/ut_reg_pkg.sv
../../rtl/cfg/ut_cfg_commit.sv
../../rtl/cfg/ut_cfg_pair.sv
ut_cfg_pair_props.sv
ut_cfg_pair_formal.sv

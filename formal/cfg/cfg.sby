[tasks]
prove
cover
bmc
bmc_entry

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 16
bmc: mode bmc
bmc: depth 12
bmc_entry: mode bmc
bmc_entry: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices
bmc: smtbmc bitwuzla
bmc_entry: smtbmc bitwuzla

[script]
prove: read_slang -DFORMAL -DSYNTHESIS --top ut_cfg_pair_formal ut_pkg.sv ut_ram_1r1w_watch.sv ut_ram_1p_watch.sv ut_reg_pkg.sv ut_cfg_commit.sv ut_cfg_pair.sv ut_cfg_limit.sv ut_cfg_pair_props.sv ut_cfg_entry_props.sv ut_cfg_pair_formal.sv
cover: read_slang -DFORMAL -DSYNTHESIS -DCOVER -DAFTER_INIT --top ut_cfg_pair_formal ut_pkg.sv ut_ram_1r1w_watch.sv ut_ram_1p_watch.sv ut_reg_pkg.sv ut_cfg_commit.sv ut_cfg_pair.sv ut_cfg_limit.sv ut_cfg_pair_props.sv ut_cfg_entry_props.sv ut_cfg_pair_formal.sv
bmc: read_slang -DFORMAL -DSYNTHESIS -DAFTER_INIT --top ut_cfg_pair_formal ut_pkg.sv ut_ram_1r1w_watch.sv ut_ram_1p_watch.sv ut_reg_pkg.sv ut_cfg_commit.sv ut_cfg_pair.sv ut_cfg_limit.sv ut_cfg_pair_props.sv ut_cfg_entry_props.sv ut_cfg_pair_formal.sv
bmc_entry: read_slang -DFORMAL -DSYNTHESIS -DAFTER_INIT --top ut_cfg_pair_formal ut_pkg.sv ut_ram_1r1w_watch.sv ut_ram_1p_watch.sv ut_reg_pkg.sv ut_cfg_commit.sv ut_cfg_pair.sv ut_cfg_limit.sv ut_cfg_pair_props.sv ut_cfg_entry_props.sv ut_cfg_pair_formal.sv
prep -top ut_cfg_pair_formal
delete t:$mul
setundef -undriven -anyseq
bmc: select -set keep ut_cfg_pair_formal/u_props.c_*
bmc_entry: select -set keep ut_cfg_pair_formal/u_entry.c_*
bmc: chformal -assert -remove ut_cfg_pair_formal/t:$check @keep %d
bmc_entry: chformal -assert -remove ut_cfg_pair_formal/t:$check @keep %d

[files]
../../rtl/pkg/ut_pkg.sv
../../rtl/cfg/ut_reg_pkg.sv
../../rtl/cfg/ut_cfg_commit.sv
../../rtl/cfg/ut_cfg_pair.sv
../../rtl/cfg/ut_cfg_limit.sv
ut_ram_1r1w_watch.sv
ut_ram_1p_watch.sv
ut_cfg_pair_props.sv
ut_cfg_entry_props.sv
ut_cfg_pair_formal.sv

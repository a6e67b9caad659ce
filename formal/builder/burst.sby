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
bmc: depth 10

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -DFORMAL -DSYNTHESIS -DUT_NUM_PAIRS=4 --top ut_burst_formal ut_pkg.sv ut_fifo.sv ut_ram_1r1w.sv ut_tag_hold.sv ut_decision_pkg.sv ut_bld_pkg.sv ut_bld_id_fifo.sv ut_order_builder.sv ut_burst_props.sv ut_burst_formal.sv
cover: read_slang -DFORMAL -DSYNTHESIS -DUT_NUM_PAIRS=4 -DCOVER --top ut_burst_formal ut_pkg.sv ut_fifo.sv ut_ram_1r1w.sv ut_tag_hold.sv ut_decision_pkg.sv ut_bld_pkg.sv ut_bld_id_fifo.sv ut_order_builder.sv ut_burst_props.sv ut_burst_formal.sv
bmc: read_slang -DFORMAL -DSYNTHESIS -DUT_NUM_PAIRS=4 --top ut_burst_formal ut_pkg.sv ut_fifo.sv ut_ram_1r1w.sv ut_tag_hold.sv ut_decision_pkg.sv ut_bld_pkg.sv ut_bld_id_fifo.sv ut_order_builder.sv ut_burst_props.sv ut_burst_formal.sv
prep -top ut_burst_formal
bmc: select -set keep ut_burst_formal/u_props.b_*
bmc: chformal -assert -remove ut_burst_formal/t:$check @keep %d

[files]
../../rtl/pkg/ut_pkg.sv
../../rtl/common/ut_fifo.sv
../../rtl/common/ut_ram_1r1w.sv
../../rtl/common/ut_tag_hold.sv
../../rtl/decision/ut_decision_pkg.sv
../../rtl/decision/ut_bld_pkg.sv
../../rtl/decision/ut_bld_id_fifo.sv
../../rtl/decision/ut_order_builder.sv
ut_burst_props.sv
ut_burst_formal.sv

[tasks]
prove_small   prove_task
prove_medium  prove_task medium
prove_large   prove_task large
cover
bmc           bmc_task

[options]
prove_task: mode prove
prove_task: depth 4
cover: mode cover
cover: depth 14
bmc_task: mode bmc
bmc_task: depth 14

[engines]
smtbmc bitwuzla

[script]
prove_small: read_slang -DFORMAL -DSYNTHESIS --top ut_arbiter_formal ut_pkg.sv ut_ram_1r1w.sv ut_arb_pkg.sv ut_standby_buffer.sv ut_feed_arbiter.sv ut_arbiter_props.sv ut_standby_props.sv ut_arbiter_lemmas.sv ut_arbiter_formal.sv ut_arbiter_binds.sv
medium: read_slang -DFORMAL -DSYNTHESIS -G RING_WORDS=16 -G MAX_FRAME_WORDS=5 -G DESC_DEPTH=4 -G TIME_W=8 -G SEQ_SPACE=16 --top ut_arbiter_formal ut_pkg.sv ut_ram_1r1w.sv ut_arb_pkg.sv ut_standby_buffer.sv ut_feed_arbiter.sv ut_arbiter_props.sv ut_standby_props.sv ut_arbiter_lemmas.sv ut_arbiter_formal.sv ut_arbiter_binds.sv
large: read_slang -DFORMAL -DSYNTHESIS -G RING_WORDS=64 -G MAX_FRAME_WORDS=12 -G DESC_DEPTH=8 -G TIME_W=16 -G SEQ_SPACE=32 --top ut_arbiter_formal ut_pkg.sv ut_ram_1r1w.sv ut_arb_pkg.sv ut_standby_buffer.sv ut_feed_arbiter.sv ut_arbiter_props.sv ut_standby_props.sv ut_arbiter_lemmas.sv ut_arbiter_formal.sv ut_arbiter_binds.sv
cover: read_slang -DFORMAL -DSYNTHESIS -DCOVER --top ut_arbiter_formal ut_pkg.sv ut_ram_1r1w.sv ut_arb_pkg.sv ut_standby_buffer.sv ut_feed_arbiter.sv ut_arbiter_props.sv ut_standby_props.sv ut_arbiter_lemmas.sv ut_arbiter_formal.sv ut_arbiter_binds.sv
bmc: read_slang -DFORMAL -DSYNTHESIS --top ut_arbiter_formal ut_pkg.sv ut_ram_1r1w.sv ut_arb_pkg.sv ut_standby_buffer.sv ut_feed_arbiter.sv ut_arbiter_props.sv ut_standby_props.sv ut_arbiter_lemmas.sv ut_arbiter_formal.sv ut_arbiter_binds.sv
prep -top ut_arbiter_formal
bmc_task: select -set keep ut_arbiter_formal/u_props.a_* ut_arbiter_formal/u_dut.*.b_* %u
bmc_task: chformal -assert -remove ut_arbiter_formal/t:$check @keep %d

[files]
../../rtl/pkg/ut_pkg.sv
../../rtl/common/ut_ram_1r1w.sv
../../rtl/ingress/ut_arb_pkg.sv
../../rtl/ingress/ut_standby_buffer.sv
../../rtl/ingress/ut_feed_arbiter.sv
ut_arbiter_props.sv
ut_standby_props.sv
ut_arbiter_lemmas.sv
ut_arbiter_formal.sv
ut_arbiter_binds.sv

[tasks]
bld_prove
bld_cover
bld_bmc
log_prove
log_cover
log_bmc
alloc_prove
alloc_cover
alloc_bmc

[options]
bld_prove: mode prove
bld_prove: depth 4
bld_cover: mode cover
bld_cover: depth 16
bld_bmc: mode bmc
bld_bmc: depth 10
log_prove: mode prove
log_prove: depth 4
log_cover: mode cover
log_cover: depth 16
log_bmc: mode bmc
log_bmc: depth 6
alloc_prove: mode prove
alloc_prove: depth 4
alloc_cover: mode cover
alloc_cover: depth 12
alloc_bmc: mode bmc
alloc_bmc: depth 10

[engines]
smtbmc bitwuzla

[script]
bld_prove: read_slang -DFORMAL -DSYNTHESIS -DUT_NUM_PAIRS=4 --top ut_bld_held_formal ut_pkg.sv ut_fifo.sv ut_ram_1r1w.sv ut_tag_hold.sv ut_decision_pkg.sv ut_bld_pkg.sv ut_bld_id_fifo.sv ut_order_builder.sv ut_held_props.sv ut_bld_held_formal.sv
bld_cover: read_slang -DFORMAL -DSYNTHESIS -DUT_NUM_PAIRS=4 -DCOVER --top ut_bld_held_formal ut_pkg.sv ut_fifo.sv ut_ram_1r1w.sv ut_tag_hold.sv ut_decision_pkg.sv ut_bld_pkg.sv ut_bld_id_fifo.sv ut_order_builder.sv ut_held_props.sv ut_bld_held_formal.sv
bld_bmc: read_slang -DFORMAL -DSYNTHESIS -DUT_NUM_PAIRS=4 --top ut_bld_held_formal ut_pkg.sv ut_fifo.sv ut_ram_1r1w.sv ut_tag_hold.sv ut_decision_pkg.sv ut_bld_pkg.sv ut_bld_id_fifo.sv ut_order_builder.sv ut_held_props.sv ut_bld_held_formal.sv
log_prove: read_slang -DFORMAL -DSYNTHESIS -G DEPTH=4 --top ut_log_held_formal ut_pkg.sv ut_ram_1r1w.sv ut_tag_hold.sv ut_audit_pkg.sv ut_audit_fifo.sv ut_audit_queue.sv ut_held_props.sv ut_fifo_watch.sv ut_log_held_formal.sv
log_cover: read_slang -DFORMAL -DSYNTHESIS -G DEPTH=4 -DCOVER --top ut_log_held_formal ut_pkg.sv ut_ram_1r1w.sv ut_tag_hold.sv ut_audit_pkg.sv ut_audit_fifo.sv ut_audit_queue.sv ut_held_props.sv ut_fifo_watch.sv ut_log_held_formal.sv
log_bmc: read_slang -DFORMAL -DSYNTHESIS -G DEPTH=4 -DSTART_ANY --top ut_log_held_formal ut_pkg.sv ut_ram_1r1w.sv ut_tag_hold.sv ut_audit_pkg.sv ut_audit_fifo.sv ut_audit_queue.sv ut_held_props.sv ut_fifo_watch.sv ut_log_held_formal.sv
alloc_prove: read_slang -DFORMAL -DSYNTHESIS --top ut_alloc_formal ut_pkg.sv ut_book_tags.sv ut_alloc_props.sv ut_alloc_formal.sv
alloc_cover: read_slang -DFORMAL -DSYNTHESIS -DCOVER --top ut_alloc_formal ut_pkg.sv ut_book_tags.sv ut_alloc_props.sv ut_alloc_formal.sv
alloc_bmc: read_slang -DFORMAL -DSYNTHESIS --top ut_alloc_formal ut_pkg.sv ut_book_tags.sv ut_alloc_props.sv ut_alloc_formal.sv
bld_prove: prep -top ut_bld_held_formal
bld_cover: prep -top ut_bld_held_formal
bld_bmc: prep -top ut_bld_held_formal
bld_bmc: select -set keep ut_bld_held_formal/u_props.t_* ut_bld_held_formal/p_out_pair
bld_bmc: chformal -assert -remove ut_bld_held_formal/t:$check @keep %d
log_prove: prep -top ut_log_held_formal
log_cover: prep -top ut_log_held_formal
log_bmc: prep -top ut_log_held_formal
log_bmc: select -set keep ut_log_held_formal/u_props.t_*
log_bmc: chformal -assert -remove ut_log_held_formal/t:$check @keep %d
alloc_prove: prep -top ut_alloc_formal
alloc_cover: prep -top ut_alloc_formal
alloc_bmc: prep -top ut_alloc_formal
alloc_bmc: select -set keep ut_alloc_formal/u_props.t_*
alloc_bmc: chformal -assert -remove ut_alloc_formal/t:$check @keep %d

[files]
../../rtl/pkg/ut_pkg.sv
../../rtl/common/ut_fifo.sv
../../rtl/common/ut_ram_1r1w.sv
../../rtl/common/ut_tag_hold.sv
../../rtl/decision/ut_decision_pkg.sv
../../rtl/decision/ut_bld_pkg.sv
../../rtl/decision/ut_bld_id_fifo.sv
../../rtl/decision/ut_order_builder.sv
../../rtl/audit/ut_audit_pkg.sv
../../rtl/audit/ut_audit_fifo.sv
../../rtl/audit/ut_audit_queue.sv
../../rtl/book/ut_book_tags.sv
ut_held_props.sv
ut_fifo_watch.sv
ut_bld_held_formal.sv
ut_log_held_formal.sv
ut_alloc_props.sv
ut_alloc_formal.sv

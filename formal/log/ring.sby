[tasks]
prove
cover
cover_reset
bmc

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12
cover_reset: mode cover
cover_reset: depth 24
bmc: mode bmc
bmc: depth 5

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -DFORMAL -DSYNTHESIS --top ut_ring_formal ut_pkg.sv ut_ram_1r1w.sv ut_audit_pkg.sv ut_audit_ring.sv ut_ring_props.sv ut_ring_formal.sv
cover: read_slang -DFORMAL -DSYNTHESIS -DCOVER -DSTART_ANY --top ut_ring_formal ut_pkg.sv ut_ram_1r1w.sv ut_audit_pkg.sv ut_audit_ring.sv ut_ring_props.sv ut_ring_formal.sv
cover_reset: read_slang -DFORMAL -DSYNTHESIS -DCOVER_RESET --top ut_ring_formal ut_pkg.sv ut_ram_1r1w.sv ut_audit_pkg.sv ut_audit_ring.sv ut_ring_props.sv ut_ring_formal.sv
bmc: read_slang -DFORMAL -DSYNTHESIS -DSTART_ANY --top ut_ring_formal ut_pkg.sv ut_ram_1r1w.sv ut_audit_pkg.sv ut_audit_ring.sv ut_ring_props.sv ut_ring_formal.sv
prep -top ut_ring_formal
bmc: select -set keep ut_ring_formal/u_props.r_*
bmc: chformal -assert -remove ut_ring_formal/t:$check @keep %d

[files]
../../rtl/pkg/ut_pkg.sv
../../rtl/common/ut_ram_1r1w.sv
../../rtl/audit/ut_audit_pkg.sv
../../rtl/audit/ut_audit_ring.sv
ut_ring_props.sv
ut_ring_formal.sv

../../../rtl/pkg/ut_pkg.sv
../../../rtl/common/ut_fifo.sv
../../../rtl/common/ut_ram_1r1w.sv
../../../rtl/common/ut_tag_hold.sv
../../../rtl/decision/ut_decision_pkg.sv
../../../rtl/decision/ut_bld_pkg.sv
../../../rtl/decision/ut_bld_id_fifo.sv
../../../rtl/decision/ut_order_builder.sv
../../../rtl/audit/ut_audit_pkg.sv
../../../rtl/audit/ut_audit_fifo.sv
../../../rtl/audit/ut_audit_queue.sv
../../../rtl/top/ut_event_map.sv
../../../rtl/book/ut_book_tags.sv
../../../formal/builder/ut_burst_props.sv
../../../formal/builder/ut_burst_binds.sv
../../../formal/tags/ut_held_props.sv
../../../formal/tags/ut_bld_held_formal.sv
../../../formal/tags/ut_log_held_formal.sv
../../../formal/tags/ut_alloc_props.sv
../../../formal/tags/ut_alloc_formal.sv
tb_tags_props.sv

../../../rtl/pkg/ut_pkg.sv
../../../rtl/common/ut_fifo.sv
../../../rtl/common/ut_ram_1r1w.sv
../../../rtl/common/ut_tag_hold.sv
../../../rtl/audit/ut_audit_pkg.sv
../../../rtl/audit/ut_audit_fifo.sv
../../../rtl/audit/ut_audit_queue.sv
../../../rtl/audit/ut_audit_history.sv
../../../rtl/audit/ut_audit_build.sv
../../../rtl/audit/ut_audit_ring.sv
../../../rtl/audit/ut_audit.sv
../../../formal/log/ut_ring_props.sv
../../../formal/log/ut_ring_binds.sv
tb_ring_props.sv

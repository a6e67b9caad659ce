rtl/audit/ut_audit_pkg.sv
rtl/audit/ut_audit_fifo.sv
rtl/audit/ut_audit_queue.sv
rtl/audit/ut_audit_history.sv
rtl/audit/ut_audit_build.sv
rtl/audit/ut_audit_ring.sv
rtl/audit/ut_audit.sv

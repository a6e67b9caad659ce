../../../rtl/pkg/ut_pkg.sv
../../../rtl/audit/ut_audit_pkg.sv
../../../rtl/audit/ut_audit_build.sv
tb_audit_build.sv

rtl/pkg/ut_pkg.sv
rtl/mon/ut_mon_pkg.sv
-f rtl/common/files.f
-f rtl/cfg/cfg.f

rtl/pkg/ut_pkg.sv
-f rtl/common/files.f
-f rtl/ingress/parser.f
-f rtl/ingress/arbiter.f
-f rtl/lookup/lookup.f
-f rtl/book/book.f
-f rtl/est/est.f
-f rtl/decision/decision.f
-f rtl/mon/mon.f
-f rtl/audit/audit.f
-f rtl/cfg/cfg.f
rtl/top/ut_event_map.sv
rtl/top/ut_t2t_top.sv

rtl/ingress/ut_arb_pkg.sv
rtl/ingress/ut_standby_buffer.sv
rtl/ingress/ut_feed_arbiter.sv

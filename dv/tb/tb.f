+incdir+.
+incdir+../model
../model/ut_ref_pkg.sv
ut_tb_pkg.sv
ut_feed_bfm.sv
ut_session_bfm.sv
ut_apb_bfm.sv
ut_tb_invariants.sv
ut_tb_scoreboard.sv
ut_tb_log.sv
tb_top.sv

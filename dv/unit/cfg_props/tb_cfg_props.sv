// The configuration unit's own tests, with the proved bank select properties
// bound into ut_cfg
`timescale 1ns / 1ps
module tb_cfg_props;

  tb_cfg u_tests ();

  bind ut_cfg ut_cfg_pair_props u_pair_props (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_out        ({
        u_commit.out_lim_r,
        u_commit.out_fsm_r,
        u_commit.out_cmp_r,
        u_commit.out_est_r,
        u_commit.out_leg_r
      }),
      .i_flip       ({flip_lim, flip_fsm, flip_cmp, flip_est, flip_leg}),
      .i_sel        (u_pair.sel_r),
      .i_pend       (u_pair.pend_r),
      .i_idle       (u_pair.state_r == u_pair.S_IDLE),
      .i_init_done  (u_pair.init_done_r),
      .i_collide    ({
        u_pair.u_bkt_ram.i_wen && u_pair.u_bkt_ram.i_ren &&
            (u_pair.u_bkt_ram.i_waddr == u_pair.u_bkt_ram.i_raddr),
        u_pair.u_fsm_ram.i_wen && u_pair.u_fsm_ram.i_ren &&
            (u_pair.u_fsm_ram.i_waddr == u_pair.u_fsm_ram.i_raddr),
        u_pair.u_cmp_ram.i_wen && u_pair.u_cmp_ram.i_ren &&
            (u_pair.u_cmp_ram.i_waddr == u_pair.u_cmp_ram.i_raddr),
        u_pair.u_est_ram.i_wen && u_pair.u_est_ram.i_ren &&
            (u_pair.u_est_ram.i_waddr == u_pair.u_est_ram.i_raddr),
        u_pair.u_leg_ram.i_wen && u_pair.u_leg_ram.i_ren &&
            (u_pair.u_leg_ram.i_waddr == u_pair.u_leg_ram.i_raddr)
      }),
      .i_gcfg       (o_risk_gcfg),
      .i_gcfg_shadow(u_commit.risk_shadow_r)
  );

endmodule

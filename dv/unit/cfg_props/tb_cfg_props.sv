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

  // Data properties on three entries and three slots that the tests write,
  // make baskets of and read on every port. S_WR of ut_cfg_pair is 5.
`define WATCH_ENTRY(NAME, PAIR, SLOT) \
  bind ut_cfg ut_cfg_entry_props NAME ( \
      .i_clk          (i_clk), \
      .i_rst_n        (i_rst_n), \
      .i_pair         (pair_t'(PAIR)), \
      .i_slot         (slot_t'(SLOT)), \
      .i_sw_valid     (pair_valid_r), \
      .i_sw_write     (req_write_r), \
      .i_sw_active    (upper_half), \
      .i_sw_pair      (entry), \
      .i_sw_word      (entry_word), \
      .i_sw_wdata     (req_wdata_r), \
      .i_sw_done      (pair_done), \
      .i_sw_rdata     (pair_rdata), \
      .i_struct       (u_pair.struct_r[PAIR]), \
      .i_struct_clear (struct_clear_r), \
      .i_commit_accept(commit_accept), \
      .i_drained      (i_drained[PAIR]), \
      .i_land         (u_pair.state_r == 3'd5), \
      .i_flip         ({flip_lim, flip_fsm, flip_cmp, flip_est, flip_leg}), \
      .i_sel          ({u_pair.sel_r[4][PAIR], u_pair.sel_r[3][PAIR], u_pair.sel_r[2][PAIR], \
                        u_pair.sel_r[1][PAIR], u_pair.sel_r[0][PAIR]}), \
      .i_pend         ({u_pair.pend_r[4][PAIR], u_pair.pend_r[3][PAIR], u_pair.pend_r[2][PAIR], \
                        u_pair.pend_r[1][PAIR], u_pair.pend_r[0][PAIR]}), \
      .i_init_done    (pair_init_done), \
      .i_walk         (u_pair.walk_r), \
      .i_rd_en        ({i_bkt_rd_en, i_fsm_rd_en, i_cmp_rd_en, i_est_rd_en, i_leg_rd_en}), \
      .i_rd_pair      ({i_bkt_rd_pair, i_fsm_rd_pair, i_cmp_rd_pair, i_est_rd_pair, i_leg_rd_pair}), \
      .i_leg_data     (o_leg_rd_data), \
      .i_est_data     (o_est_rd_data), \
      .i_fsm_data     (o_fsm_rd_data), \
      .i_leg_mem      ({u_pair.u_leg_ram.g_array.mem_r[256 + PAIR], u_pair.u_leg_ram.g_array.mem_r[PAIR]}), \
      .i_est_mem      ({u_pair.u_est_ram.g_array.mem_r[256 + PAIR], u_pair.u_est_ram.g_array.mem_r[PAIR]}), \
      .i_fsm_mem      ({u_pair.u_fsm_ram.g_array.mem_r[256 + PAIR], u_pair.u_fsm_ram.g_array.mem_r[PAIR]}), \
      .i_soft_mem     ({u_pair.u_soft_ram.g_array.mem_r[256 + PAIR], u_pair.u_soft_ram.g_array.mem_r[PAIR]}), \
      .i_lim_sw_valid (limit_valid_r), \
      .i_lim_sw_write (req_write_r), \
      .i_lim_sw_active(upper_half), \
      .i_lim_sw_slot  (req_addr_r[2+:SLOT_W]), \
      .i_lim_sw_wdata (req_wdata_r), \
      .i_lim_sw_done  (limit_done), \
      .i_lim_sw_rdata (limit_rdata), \
      .i_lim_flip     (flip_lim), \
      .i_lim_sel      (u_limit.sel_r[SLOT]), \
      .i_lim_pend     (u_limit.pend_r[SLOT]), \
      .i_lim_init_done(limit_init_done), \
      .i_lim_walk     (u_limit.walk_r), \
      .i_lim_rd_en    (i_lim_rd_en), \
      .i_lim_rd_slot  (i_lim_rd_slot), \
      .i_lim_rd_data  (o_lim_rd_data), \
      .i_lim_mem      ({u_limit.u_soft_ram.g_array.mem_r[1024 + SLOT], u_limit.u_soft_ram.g_array.mem_r[SLOT], \
                        u_limit.g_stage[2].u_stage_ram.g_array.mem_r[1024 + SLOT], \
                        u_limit.g_stage[2].u_stage_ram.g_array.mem_r[SLOT], \
                        u_limit.g_stage[1].u_stage_ram.g_array.mem_r[1024 + SLOT], \
                        u_limit.g_stage[1].u_stage_ram.g_array.mem_r[SLOT], \
                        u_limit.g_stage[0].u_stage_ram.g_array.mem_r[1024 + SLOT], \
                        u_limit.g_stage[0].u_stage_ram.g_array.mem_r[SLOT]}) \
  );

  `WATCH_ENTRY(u_entry_props_3, 3, 7)
  `WATCH_ENTRY(u_entry_props_4, 4, 1)
  `WATCH_ENTRY(u_entry_props_5, 5, 12)

endmodule

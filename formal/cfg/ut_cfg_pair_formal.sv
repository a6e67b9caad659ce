// Formal harness of the banked pair tables at production size. The
// environment issues commits and accesses as ut_cfg does: a commit opens
// when no access is in flight, each stage's pulse flips its table once and
// in pipeline order, and software waits until risk's pulse has closed it.
module ut_cfg_pair_formal
  import ut_pkg::*;
  import ut_reg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Free stage reads
    input logic  [4:0] i_rd_en,
    input pair_t [4:0] i_rd_pair,

    // Free commit and stage pulses
    input logic       i_accept,
    input logic [4:0] i_pulse,
    input logic       i_struct_clear,

    // Free software accesses
    input logic              i_sw_valid,
    input logic              i_sw_write,
    input logic              i_sw_active,
    input pair_t             i_sw_pair,
    input pair_word_t        i_sw_word,
    input logic       [31:0] i_sw_wdata
);

  localparam int unsigned TABLES = 5;

  // Reset in the first cycle
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // Commit outstanding per stage, and software access in flight
  logic [TABLES-1:0] out_r;
  logic busy_r;
  logic [TABLES-1:0] flip;
  logic sw_done;
  logic init_done;

  assign flip = i_pulse & out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r  <= '0;
      busy_r <= 1'b0;
    end else begin
      if (i_accept) begin
        out_r <= '1;
      end else begin
        out_r <= out_r & ~i_pulse;
      end
      if (i_sw_valid) begin
        busy_r <= 1'b1;
      end else if (sw_done) begin
        busy_r <= 1'b0;
      end
    end
  end

  // Each stage's pulse comes after the earlier stages' pulses
  logic [TABLES-1:0] pulse_early;

  always_comb begin
    for (int t = 0; t < TABLES; t++) begin
      pulse_early[t] = flip[t] && ((out_r & ((TABLES'(1) << t) - 1'b1)) != '0);
    end
  end

  always_comb begin
`ifdef AFTER_INIT
    // Start from the state that the walk leaves, because the walk alone
    // takes more cycles than a bounded run can afford
    if (first_r) begin
      assume (i_rst_n && u_dut.init_done_r && (u_dut.state_r == 3'd0) && !u_dut.done_r);
      assume ((u_dut.sel_r == '0) && (u_dut.pend_r == '0) && (u_dut.struct_r == '0));
      assume ((out_r == '0) && !busy_r && !u_props.running_r);
    end
`else
    if (first_r) begin
      assume (!i_rst_n);
    end
`endif
    if (!i_rst_n) begin
      assume (!i_sw_valid && !i_accept && (i_rd_en == '0));
    end
    assume (pulse_early == '0);
    assume (!(i_accept && ((out_r != '0) || (busy_r && !sw_done) || i_sw_valid)));
    assume (!(i_sw_valid && ((busy_r && !sw_done) || !init_done || (out_r != '0))));
    assume (!((i_rd_en != '0) && !init_done));
  end

  // Unit under proof
  leg_cfg_t leg_data;
  est_cfg_t est_data;
  cmp_cfg_t cmp_data;
  fsm_cfg_t fsm_data;
  bucket_cfg_t bkt_data;
  logic [NUM_PAIRS-1:0] structural;
  logic [31:0] sw_rdata;

  ut_cfg_pair u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_leg_rd_en   (i_rd_en[0]),
      .i_leg_rd_pair (i_rd_pair[0]),
      .o_leg_rd_data (leg_data),
      .i_est_rd_en   (i_rd_en[1]),
      .i_est_rd_pair (i_rd_pair[1]),
      .o_est_rd_data (est_data),
      .i_cmp_rd_en   (i_rd_en[2]),
      .i_cmp_rd_pair (i_rd_pair[2]),
      .o_cmp_rd_data (cmp_data),
      .i_fsm_rd_en   (i_rd_en[3]),
      .i_fsm_rd_pair (i_rd_pair[3]),
      .o_fsm_rd_data (fsm_data),
      .i_bkt_rd_en   (i_rd_en[4]),
      .i_bkt_rd_pair (i_rd_pair[4]),
      .o_bkt_rd_data (bkt_data),
      .i_flip_leg    (flip[0]),
      .i_flip_est    (flip[1]),
      .i_flip_cmp    (flip[2]),
      .i_flip_fsm    (flip[3]),
      .i_flip_bkt    (flip[4]),
      .o_struct      (structural),
      .i_struct_clear(i_struct_clear),
      .i_sw_valid    (i_sw_valid),
      .i_sw_write    (i_sw_write),
      .i_sw_active   (i_sw_active),
      .i_sw_pair     (i_sw_pair),
      .i_sw_word     (i_sw_word),
      .i_sw_wdata    (i_sw_wdata),
      .o_sw_done     (sw_done),
      .o_sw_rdata    (sw_rdata),
      .o_init_done   (init_done)
  );

  // Stage reads against table writes, at the RAM ports
  logic [TABLES-1:0] collide;

  assign collide[0] = u_dut.u_leg_ram.i_wen && u_dut.u_leg_ram.i_ren &&
                      (u_dut.u_leg_ram.i_waddr == u_dut.u_leg_ram.i_raddr);
  assign collide[1] = u_dut.u_est_ram.i_wen && u_dut.u_est_ram.i_ren &&
                      (u_dut.u_est_ram.i_waddr == u_dut.u_est_ram.i_raddr);
  assign collide[2] = u_dut.u_cmp_ram.i_wen && u_dut.u_cmp_ram.i_ren &&
                      (u_dut.u_cmp_ram.i_waddr == u_dut.u_cmp_ram.i_raddr);
  assign collide[3] = u_dut.u_fsm_ram.i_wen && u_dut.u_fsm_ram.i_ren &&
                      (u_dut.u_fsm_ram.i_waddr == u_dut.u_fsm_ram.i_raddr);
  assign collide[4] = u_dut.u_bkt_ram.i_wen && u_dut.u_bkt_ram.i_ren &&
                      (u_dut.u_bkt_ram.i_waddr == u_dut.u_bkt_ram.i_raddr);

  // Properties (S_IDLE is 0)
  ut_cfg_pair_props u_props (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_out      (out_r),
      .i_flip     (flip),
      .i_sel      (u_dut.sel_r),
      .i_pend     (u_dut.pend_r),
      .i_idle     (u_dut.state_r == 3'd0),
      .i_init_done(init_done),
      .i_collide  (collide)
  );

  // Lemma on the environment: an access in flight keeps the sequencer busy
  e_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((busy_r && !init_done) || (!busy_r && (u_dut.state_r != 3'd0))));

`ifdef COVER
  // Reachability: a written entry switched by a whole commit, with stage
  // reads in between
  c_written :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      sw_done && (u_dut.pend_r[0] != '0) && (out_r == '0));

  c_switched :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      u_props.running_r && u_props.flip_q_r[4] && (u_dut.sel_r[4] != u_props.sel_q_r[4]));

  c_read_between :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rd_en[4] && !out_r[0] && out_r[4] && (u_dut.pend_r[4] != '0)));
`endif

endmodule

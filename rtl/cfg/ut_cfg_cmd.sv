// Table commands started from registers: instrument-table insert and delete,
// fan-out writes, book reads and position reads and reloads. Each command
// captures its operands when it starts and holds them until its done, so
// software may rewrite the operand registers while a command runs.
module ut_cfg_cmd
  import ut_pkg::*;
  import ut_reg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Starts from the register block
    input logic                 i_lk_start,
    input logic                 i_fo_start,
    input logic                 i_bk_start,
    input logic                 i_pos_start,
    input logic [         31:0] i_wdata,
    input logic [INST_ID_W-1:0] i_lk_key,
    input pos_t                 i_pos_wdata,

    // Status and results for register reads
    output logic       [NUM_CMDS-1:0] o_busy,
    output logic       [        31:0] o_lk_word,
    output lk_result_e                o_lk_result,
    output logic       [        31:0] o_fo_word,
    output logic       [        31:0] o_bk_word,
    output book_view_t                o_bk_data,
    output logic       [        31:0] o_pos_word,
    output pos_view_t                 o_pos_data,

    // Instrument-table command
    output logic       o_lk_cmd_valid,
    output lk_cmd_t    o_lk_cmd,
    input  logic       i_lk_cmd_busy,
    input  logic       i_lk_cmd_done,
    input  lk_result_e i_lk_cmd_result,

    // Fan-out write
    output logic  o_fo_wr_valid,
    output slot_t o_fo_wr_slot,
    output lane_t o_fo_wr_lane,
    output pair_t o_fo_wr_pair,
    output logic  o_fo_wr_enable,
    input  logic  i_fo_wr_done,

    // Book read
    output logic       o_bk_rd_valid,
    output slot_t      o_bk_rd_slot,
    input  logic       i_bk_rd_done,
    input  book_view_t i_bk_rd_data,

    // Position read and reload
    output logic      o_pos_rd_valid,
    output slot_t     o_pos_rd_slot,
    input  logic      i_pos_rd_done,
    input  pos_view_t i_pos_rd_data,
    output logic      o_pos_wr_valid,
    output slot_t     o_pos_wr_slot,
    output pos_t      o_pos_wr_data,
    input  logic      i_pos_wr_done
);

  lk_cmd_t lk_cmd_r;
  logic lk_start_r;
  lk_result_e lk_result_r;
  logic [31:0] fo_word_r;
  logic fo_valid_r;
  slot_t bk_slot_r;
  logic bk_valid_r;
  book_view_t bk_data_r;
  logic [31:0] pos_word_r;
  pos_t pos_wr_data_r;
  logic pos_rd_valid_r;
  logic pos_wr_valid_r;
  pos_view_t pos_data_r;

  // Instrument table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lk_cmd_r <= '0;
      lk_start_r <= 1'b0;
      lk_result_r <= LKR_OK;
    end else begin
      if (i_lk_start) begin
        lk_cmd_r.op <= lk_op_e'(i_wdata[1:0]);
        lk_cmd_r.key <= i_lk_key;
        lk_cmd_r.slot <= i_wdata[LK_SLOT_LSB+:SLOT_W];
        lk_start_r <= 1'b1;
      end else if (o_lk_cmd_valid) begin
        lk_start_r <= 1'b0;
      end
      if (i_lk_cmd_done) lk_result_r <= i_lk_cmd_result;
    end
  end

  // A start is refused while the lookup is busy, and the lookup only turns
  // busy after our valid, so the pending start alone is the valid. Gating it
  // with the lookup's busy put an input-to-output path through this unit.
  assign o_lk_cmd_valid = lk_start_r;
  assign o_lk_cmd = lk_cmd_r;

  // Fan-out
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fo_word_r  <= '0;
      fo_valid_r <= 1'b0;
    end else if (i_fo_start) begin
      fo_word_r  <= i_wdata & FO_CMD_MASK;
      fo_valid_r <= 1'b1;
    end else if (i_fo_wr_done) begin
      fo_valid_r <= 1'b0;
    end
  end

  assign o_fo_wr_valid  = fo_valid_r;
  assign o_fo_wr_slot   = fo_word_r[SLOT_W-1:0];
  assign o_fo_wr_lane   = fo_word_r[FO_LANE_LSB+:LANE_W];
  assign o_fo_wr_pair   = fo_word_r[FO_PAIR_LSB+:PAIR_W];
  assign o_fo_wr_enable = fo_word_r[FO_ENABLE];

  // Book
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bk_slot_r  <= '0;
      bk_valid_r <= 1'b0;
      bk_data_r  <= '0;
    end else if (i_bk_start) begin
      bk_slot_r  <= i_wdata[SLOT_W-1:0];
      bk_valid_r <= 1'b1;
    end else if (i_bk_rd_done && bk_valid_r) begin
      bk_valid_r <= 1'b0;
      bk_data_r  <= i_bk_rd_data;
    end
  end

  assign o_bk_rd_valid = bk_valid_r;
  assign o_bk_rd_slot  = bk_slot_r;

  // Positions
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_word_r <= '0;
      pos_wr_data_r <= '0;
      pos_rd_valid_r <= 1'b0;
      pos_wr_valid_r <= 1'b0;
      pos_data_r <= '0;
    end else if (i_pos_start) begin
      pos_word_r <= i_wdata & POS_CMD_MASK;
      pos_wr_data_r <= i_pos_wdata;
      pos_rd_valid_r <= !i_wdata[POS_WRITE];
      pos_wr_valid_r <= i_wdata[POS_WRITE];
    end else begin
      if (i_pos_rd_done && pos_rd_valid_r) begin
        pos_rd_valid_r <= 1'b0;
        pos_data_r <= i_pos_rd_data;
      end
      if (i_pos_wr_done) pos_wr_valid_r <= 1'b0;
    end
  end

  assign o_pos_rd_valid = pos_rd_valid_r;
  assign o_pos_rd_slot  = pos_word_r[SLOT_W-1:0];
  assign o_pos_wr_valid = pos_wr_valid_r;
  assign o_pos_wr_slot  = pos_word_r[SLOT_W-1:0];
  assign o_pos_wr_data  = pos_wr_data_r;

  // Status. The lookup raises its busy the cycle after the start pulse, so
  // the pending start and the lookup's busy together cover the whole command.
  always_comb begin
    o_busy = '0;
    o_busy[CMD_LOOKUP] = lk_start_r || i_lk_cmd_busy;
    o_busy[CMD_FANOUT] = fo_valid_r;
    o_busy[CMD_BOOK] = bk_valid_r;
    o_busy[CMD_POSITION] = pos_rd_valid_r || pos_wr_valid_r;
  end

  always_comb begin
    o_lk_word = '0;
    o_lk_word[1:0] = lk_cmd_r.op;
    o_lk_word[LK_SLOT_LSB+:SLOT_W] = lk_cmd_r.slot;
  end

  assign o_lk_result = lk_result_r;
  assign o_fo_word   = fo_word_r;
  assign o_bk_word   = 32'(bk_slot_r);
  assign o_bk_data   = bk_data_r;
  assign o_pos_word  = pos_word_r;
  assign o_pos_data  = pos_data_r;

`ifndef SYNTHESIS
  a_lk_pulse_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lk_cmd_valid |-> !i_lk_cmd_busy);

  a_lk_busy_follows_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lk_cmd_valid |=> i_lk_cmd_busy);

  a_fo_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fo_wr_valid && !i_fo_wr_done |=> o_fo_wr_valid && $stable(
      fo_word_r
  ));

  a_bk_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bk_rd_valid && !i_bk_rd_done |=> o_bk_rd_valid && $stable(
      o_bk_rd_slot
  ));

  a_pos_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_pos_rd_valid || o_pos_wr_valid) && !i_pos_rd_done && !i_pos_wr_done |=>
      (o_pos_rd_valid || o_pos_wr_valid) && $stable(
      pos_word_r
  ) && $stable(
      o_pos_wr_data
  ));

  a_one_pos_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_pos_rd_valid && o_pos_wr_valid));

  a_start_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_lk_start && o_busy[CMD_LOOKUP]) && !(i_fo_start && o_busy[CMD_FANOUT]) &&
      !(i_bk_start && o_busy[CMD_BOOK]) && !(i_pos_start && o_busy[CMD_POSITION]));
`endif

endmodule

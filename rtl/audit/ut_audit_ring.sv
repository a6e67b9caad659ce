// Record ring and log port. Records are written into a RAM ring, and the
// oldest is read ahead into the RAM's output register. It starts by moving
// into the port register, which sends it as eight beats, so a record on the
// port is never touched by a later write. A write into a full ring replaces
// the oldest record not started.
module ut_audit_ring
  import ut_pkg::*;
  import ut_audit_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic     i_wr_valid,
    input log_rec_t i_wr_rec,

    input logic [LOG_FILL_W-1:0] i_irq_level,

    output logic             o_tvalid,
    input  logic             i_tready,
    output logic [LOG_W-1:0] o_tdata,
    output logic             o_tlast,

    output logic [LOG_FILL_W-1:0] o_fill,
    output logic                  o_overflow,
    output logic                  o_irq_ev
);

  localparam int unsigned REC_W = $bits(log_rec_t);

  ring_ptr_t wr_ptr_r;
  ring_ptr_t rd_ptr_r;
  logic [LOG_FILL_W-1:0] count_r;
  logic staged_r;
  logic out_valid_r;
  beat_t beat_r;
  logic [REC_W-1:0] out_r;
  logic above_r;
  logic irq_r;

  logic take;
  logic last_take;
  logic start;
  logic full;
  logic overflow;
  logic rd_issue;
  logic above;
  ring_ptr_t rd_addr;
  logic [REC_W-1:0] ram_rdata;

  // Port side
  assign take = out_valid_r && i_tready;
  assign last_take = take && (beat_r == beat_t'(LOG_BEATS - 1));
  assign start = staged_r && (!out_valid_r || last_take);

  // Ring side
  assign full = (32'(count_r) == LOG_DEPTH);
  assign overflow = i_wr_valid && full && !start;
  // A write that discards the oldest record reads the next one at once, so
  // the port never waits on a discard, and that read never meets the
  // write's address
  assign rd_issue = (count_r != '0) && (!staged_r || overflow);
  assign rd_addr = overflow ? rd_ptr_r + 1'b1 : rd_ptr_r;

  ut_ram_1r1w #(
      .DEPTH(LOG_DEPTH),
      .WIDTH(REC_W)
  ) u_ring (
      .i_clk  (i_clk),
      .i_wen  (i_wr_valid),
      .i_waddr(wr_ptr_r),
      .i_wdata(i_wr_rec),
      .i_ren  (rd_issue),
      .i_raddr(rd_addr),
      .o_rdata(ram_rdata)
  );

  // Pointers, fill and the staged copy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
      staged_r <= 1'b0;
    end else begin
      if (i_wr_valid) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (start || overflow) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      count_r <= count_r + LOG_FILL_W'(i_wr_valid && !overflow) - LOG_FILL_W'(start);
      if (rd_issue) begin
        staged_r <= 1'b1;
      end else if (start) begin
        staged_r <= 1'b0;
      end
    end
  end

  // Port register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      beat_r <= '0;
    end else if (start) begin
      out_valid_r <= 1'b1;
      beat_r <= '0;
    end else if (last_take) begin
      out_valid_r <= 1'b0;
      beat_r <= '0;
    end else if (take) begin
      beat_r <= beat_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      out_r <= ram_rdata;
    end
  end

  // Fill level interrupt
  assign above = (i_irq_level != '0) && (count_r >= i_irq_level);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      above_r <= 1'b0;
      irq_r   <= 1'b0;
    end else begin
      above_r <= above;
      irq_r   <= above && !above_r;
    end
  end

  // Idle in every reset cycle, before the synchronous reset clears the flag
  assign o_tvalid = out_valid_r && i_rst_n;
  assign o_tdata = out_r[beat_r*LOG_W+:LOG_W];
  assign o_tlast = (beat_r == beat_t'(LOG_BEATS - 1));
  assign o_fill = count_r;
  assign o_overflow = overflow;
  assign o_irq_ev = irq_r;

`ifndef SYNTHESIS
  a_fill_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= LOG_DEPTH)
  else $error("ut_audit_ring: fill above the ring depth");

  a_fill_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   full ? wr_ptr_r == rd_ptr_r : (wr_ptr_r - rd_ptr_r) == ring_ptr_t'(count_r))
  else $error("ut_audit_ring: fill does not match the pointers");

  a_no_same_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rd_issue && i_wr_valid |-> rd_addr != wr_ptr_r)
  else $error("ut_audit_ring: read and write of one slot in a cycle");

  a_staged_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) staged_r |-> count_r != '0)
  else $error("ut_audit_ring: staged record with an empty ring");

  a_staged_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) staged_r && $past(
      staged_r && !overflow && !rd_issue
  ) && $past(
      i_rst_n
  ) |-> rd_ptr_r == $past(
      rd_ptr_r
  ))
  else $error("ut_audit_ring: read pointer moved under a staged record");

  a_beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !out_valid_r |-> beat_r == '0)
  else $error("ut_audit_ring: beat count without a record");
`endif

endmodule

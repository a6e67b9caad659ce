// Trackers of the watched tag's entries in a RAM FIFO
module ut_fifo_watch
  import ut_pkg::*;
#(
    parameter  int unsigned DEPTH     = 128,
    parameter  int unsigned TRACKERS  = 4,
    localparam int unsigned ADDR_W    = $clog2(DEPTH),
    localparam int unsigned COUNT_W   = $clog2(DEPTH + 1),
    localparam int unsigned TRACKED_W = $clog2(TRACKERS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input msg_tag_t i_watch,

    // FIFO's RAM side
    input logic                   i_push,
    input msg_tag_t               i_push_tag,
    input logic     [ ADDR_W-1:0] i_wr_ptr,
    input logic                   i_read,
    input logic     [ ADDR_W-1:0] i_rd_ptr,
    input logic     [COUNT_W-1:0] i_count,
    input msg_tag_t [  DEPTH-1:0] i_slot_tag,

    output logic [TRACKED_W-1:0] o_tracked,
    output logic                 o_ok
);

  // An entry of the watched tag takes a tracker with its address when it is
  // written and frees it when it is read. We match slots and trackers one by
  // one instead of counting the RAM, because a count over the whole RAM kept
  // the induction step from closing in reasonable time.
  logic [TRACKERS-1:0] valid_r;
  logic [TRACKERS-1:0][ADDR_W-1:0] addr_r;

  // Lowest free tracker
  logic [TRACKERS-1:0] take;

  always_comb begin
    take = '0;
    for (int unsigned t = TRACKERS; t > 0; t--) begin
      if (!valid_r[t-1]) begin
        take = '0;
        take[t-1] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        if (i_push && (i_push_tag == i_watch) && take[t]) begin
          valid_r[t] <= 1'b1;
          addr_r[t]  <= i_wr_ptr;
        end else if (i_read && valid_r[t] && (addr_r[t] == i_rd_ptr)) begin
          valid_r[t] <= 1'b0;
        end
      end
    end
  end

  // The count's slots from the read pointer on hold entries
  function automatic logic in_window(logic [ADDR_W-1:0] addr);
    return (32'(ADDR_W'(addr - i_rd_ptr)) < 32'(i_count));
  endfunction

  always_comb begin
    o_tracked = '0;
    o_ok = 1'b1;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      o_tracked = o_tracked + TRACKED_W'(valid_r[t]);
      // A tracker points at a stored entry of the watched tag
      if (valid_r[t] && !(in_window(addr_r[t]) && (i_slot_tag[addr_r[t]] == i_watch))) begin
        o_ok = 1'b0;
      end
      // Trackers point at different slots
      for (int unsigned u = t + 1; u < TRACKERS; u++) begin
        if (valid_r[t] && valid_r[u] && (addr_r[t] == addr_r[u])) o_ok = 1'b0;
      end
    end
    // Every stored entry of the watched tag has a tracker
    for (int unsigned i = 0; i < DEPTH; i++) begin
      logic tracked;
      tracked = 1'b0;
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        if (valid_r[t] && (32'(addr_r[t]) == i)) tracked = 1'b1;
      end
      if (in_window(ADDR_W'(i)) && (i_slot_tag[i] == i_watch) && !tracked) o_ok = 1'b0;
    end
  end

endmodule

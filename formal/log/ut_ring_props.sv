// Order, framing and loss properties of the decision log ring at its ports
module ut_ring_props
  import ut_pkg::*;
#(
    parameter int unsigned REC_W = LOG_W * LOG_BEATS,
    parameter int unsigned IDX_W = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    // Write side
    input logic             i_wr_valid,
    input logic [REC_W-1:0] i_wr_rec,

    // Log port
    input logic             i_tvalid,
    input logic             i_tready,
    input logic [LOG_W-1:0] i_tdata,
    input logic             i_tlast,

    input logic [LOG_FILL_W-1:0] i_fill,
    input logic                  i_overflow,

    // Watched record, by its index among the writes since reset
    input logic [IDX_W-1:0] i_watch,

    // Ring state, for the lemmas that make the proof inductive
    input logic [$clog2(LOG_DEPTH)-1:0] i_wr_ptr,
    input logic [$clog2(LOG_DEPTH)-1:0] i_rd_ptr,
    input logic [       LOG_FILL_W-1:0] i_count,
    input logic                         i_staged,
    input logic [            REC_W-1:0] i_staged_rec,
    input logic [            REC_W-1:0] i_slot_rec,
    input logic [$clog2(LOG_BEATS)-1:0] i_out_beat,
    input logic [            REC_W-1:0] i_out_rec
);

  localparam int unsigned PTR_W = $clog2(LOG_DEPTH);
  localparam int unsigned BEAT_W = $clog2(LOG_BEATS);

  // Port monitors
  logic take;
  logic new_rec;
  logic [IDX_W-1:0] written_r;
  logic [IDX_W-1:0] next_r;
  logic [IDX_W-1:0] port_idx_r;
  logic on_port_r;
  logic [BEAT_W-1:0] beat_r;
  logic stall_r;
  logic [LOG_W-1:0] stall_data_r;
  logic stall_last_r;

  assign take = i_tvalid && i_tready;
  assign new_rec = i_tvalid && !on_port_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
      next_r <= '0;
      port_idx_r <= '0;
      on_port_r <= 1'b0;
      beat_r <= '0;
      stall_r <= 1'b0;
    end else begin
      written_r <= written_r + IDX_W'(i_wr_valid);
      next_r <= next_r + IDX_W'(new_rec) + IDX_W'(i_overflow);
      if (new_rec) begin
        port_idx_r <= next_r;
      end
      on_port_r <= i_tvalid && !(take && i_tlast);
      if (take) begin
        beat_r <= beat_r + 1'b1;
      end
      stall_r <= i_tvalid && !i_tready;
    end
  end

  always_ff @(posedge i_clk) begin
    stall_data_r <= i_tdata;
    stall_last_r <= i_tlast;
  end

  logic beat_changed;

  assign beat_changed = !i_tvalid || (i_tdata != stall_data_r) || (i_tlast != stall_last_r);

  // Index of the record on the port, and the oldest one not started
  logic [IDX_W-1:0] port_idx;
  logic [IDX_W-1:0] oldest;

  assign port_idx = new_rec ? next_r : port_idx_r;
  assign oldest   = next_r + IDX_W'(new_rec);

  // The watched record and what was written for it
  logic [IDX_W-1:0] watch;
  logic [REC_W-1:0] watch_rec;
  logic watch_in_ring;

  assign watch_in_ring = (watch - oldest) < (written_r - oldest);

`ifdef FORMAL
  // The watched index is fixed at reset and free, so the proof covers every
  // record
  logic [IDX_W-1:0] watch_r;
  logic [REC_W-1:0] watch_rec_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r <= i_watch;
    end
    if (i_rst_n && i_wr_valid && (written_r == watch_r)) begin
      watch_rec_r <= i_wr_rec;
    end
  end

  assign watch = watch_r;
  assign watch_rec = watch_rec_r;
`else
  // The simulator keeps the records written and not yet started, and a copy
  // of the one on the port, and checks every record. At most LOG_DEPTH + 1
  // wait, so the index modulo twice the depth is enough. The port's copy is
  // kept apart because a stalled port lets any number of writes pass it. The
  // slot lemma watches the newest record.
  localparam int unsigned SHADOW = 2 * LOG_DEPTH;

  logic [REC_W-1:0] shadow_r[SHADOW];
  logic [REC_W-1:0] port_rec_r;
  logic [REC_W-1:0] port_rec;
  logic [REC_W-1:0] oldest_rec;

  always_ff @(posedge i_clk) begin
    if (i_rst_n && i_wr_valid) begin
      shadow_r[written_r[$clog2(SHADOW)-1:0]] <= i_wr_rec;
    end
    if (new_rec) begin
      port_rec_r <= port_rec;
    end
  end

  assign watch = written_r - 1'b1;
  assign watch_rec = shadow_r[watch[$clog2(SHADOW)-1:0]];
  assign port_rec = new_rec ? shadow_r[next_r[$clog2(SHADOW)-1:0]] : port_rec_r;
  assign oldest_rec = shadow_r[oldest[$clog2(SHADOW)-1:0]];
`endif

  logic [LOG_W-1:0] watch_beat;

  assign watch_beat = watch_rec[beat_r*LOG_W+:LOG_W];

`ifdef FORMAL
  // One-expression forms for the proof. The bounded runs that start from
  // any state take the conjunction as their assumption in the first cycle.
  logic ok_last_at_seven;
  logic ok_record_whole;
  logic ok_beat_held;
  logic ok_in_order;
  logic ok_fill_exact;
  logic ok_overflow_full;
  logic ok_pointers;
  logic ok_indices;
  logic ok_staged;
  logic ok_slot;
  logic ok_port;
  logic state_ok;

  assign ok_last_at_seven = !(i_tvalid && (i_tlast != (beat_r == BEAT_W'(LOG_BEATS - 1))));
  assign ok_record_whole = !(on_port_r && !i_tvalid) && !(new_rec && (beat_r != '0));
  assign ok_beat_held = !(stall_r && beat_changed);
  assign ok_in_order = !(i_tvalid && (port_idx == watch) && (i_tdata != watch_beat));
  assign ok_fill_exact = (IDX_W'(i_fill) == written_r - oldest);
  assign ok_overflow_full = !(i_overflow && !(i_wr_valid && (32'(i_fill) == LOG_DEPTH)));

  assign ok_pointers = (i_wr_ptr == written_r[PTR_W-1:0]) && (i_rd_ptr == oldest[PTR_W-1:0]) &&
      (i_count == i_fill) && (32'(i_count) <= LOG_DEPTH);
  assign ok_indices = !(oldest > written_r) && !(i_tvalid && (port_idx >= oldest));
  assign ok_staged =
      !(i_staged && ((i_count == '0) || ((oldest == watch) && (i_staged_rec != watch_rec))));
  assign ok_slot = !(watch_in_ring && (i_slot_rec != watch_rec));
  assign ok_port = (i_out_beat == beat_r) && !(!i_tvalid && (beat_r != '0)) &&
      !(i_tvalid && (port_idx == watch) && (i_out_rec != watch_rec));

  assign state_ok = ok_last_at_seven && ok_record_whole && ok_beat_held && ok_in_order &&
      ok_fill_exact && ok_pointers && ok_indices && ok_staged && ok_slot && ok_port;

  r_last_at_seven :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_last_at_seven);

  r_record_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_record_whole);

  r_beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_beat_held);

  r_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_in_order);

  r_fill_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_fill_exact);

  r_overflow_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_overflow_full);

  // Lemmas
  q_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_pointers);

  q_indices :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_indices);

  q_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_staged);

  q_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_slot);

  q_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_port);
`else
  // Failures are counted for the testbench summary
  int unsigned errors = 0;

  // Concurrent forms for the simulator
  r_last_at_seven :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tvalid |-> (i_tlast == (beat_r == BEAT_W'(LOG_BEATS - 1))))
  else begin
    errors++;
    $error("ut_ring_props: last flag off the eighth beat");
  end

  r_record_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_tvalid && !(take && i_tlast)) |=> i_tvalid)
  else begin
    errors++;
    $error("ut_ring_props: record left the port before its last beat");
  end

  r_record_starts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) new_rec |-> (beat_r == '0))
  else begin
    errors++;
    $error("ut_ring_props: record started at beat %0d", beat_r);
  end

  r_beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_tvalid && !i_tready) |=> !beat_changed)
  else begin
    errors++;
    $error("ut_ring_props: beat changed before it was taken");
  end

  r_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tvalid |-> (i_tdata == port_rec[beat_r*LOG_W+:LOG_W]))
  else begin
    errors++;
    $error("ut_ring_props: beat %0d is not from record %0d", beat_r, port_idx);
  end

  r_fill_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) IDX_W'(i_fill) == written_r - oldest)
  else begin
    errors++;
    $error("ut_ring_props: fill %0d with %0d records waiting", i_fill, written_r - oldest);
  end

  r_overflow_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_overflow |-> (i_wr_valid && (32'(i_fill) == LOG_DEPTH)))
  else begin
    errors++;
    $error("ut_ring_props: overflow without a write into a full ring");
  end

  // Lemmas
  q_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_wr_ptr == written_r[PTR_W-1:0]) && (i_rd_ptr == oldest[PTR_W-1:0]) &&
      (i_count == i_fill) && (32'(i_count) <= LOG_DEPTH))
  else begin
    errors++;
    $error("ut_ring_props: ring pointers out of step with the port");
  end

  q_indices :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (oldest <= written_r) and (i_tvalid |-> (port_idx < oldest)))
  else begin
    errors++;
    $error("ut_ring_props: record on the port is not older than the waiting ones");
  end

  q_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_staged |-> ((i_count != '0) && (i_staged_rec == oldest_rec)))
  else begin
    errors++;
    $error("ut_ring_props: staged record is not the oldest waiting");
  end

  q_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watch_in_ring |-> (i_slot_rec == watch_rec))
  else begin
    errors++;
    $error("ut_ring_props: newest record not in its slot");
  end

  q_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_out_beat == beat_r) and (!i_tvalid |-> (beat_r == '0)) and
      (i_tvalid |-> (i_out_rec == port_rec)))
  else begin
    errors++;
    $error("ut_ring_props: port register out of step with the port");
  end

  // Events the random test must reach
  int unsigned records = 0;
  int unsigned overflows = 0;
  int unsigned stalls = 0;

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      records <= records + 32'(take && i_tlast);
      overflows <= overflows + 32'(i_overflow);
      stalls <= stalls + 32'(i_tvalid && !i_tready);
    end
  end
`endif

endmodule

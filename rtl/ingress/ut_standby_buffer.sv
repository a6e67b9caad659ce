// Standby buffer of one line: a ring of message words and a queue of packet
// descriptors in sequence order. The arbiter appends a packet at its header,
// the line's words follow it into the ring, and the verdict either marks the
// descriptor good or removes it again. The arbiter's extractor reads the head
// packet by offset while it may still be written, and pops it when done.
// The head descriptor and the tail sequence are kept in registers of their
// own, so that the arbiter's decisions never wait on a read of the queue.
// The sequences sit in a RAM, so the next head's sequence is kept in a
// register too, and the one after it is read ahead every cycle.
// The head's age is a register that counts with the time, so the arbiter's
// window compare starts from a register rather than from a subtraction.
module ut_standby_buffer
  import ut_pkg::*;
  import ut_arb_pkg::*;
#(
    parameter int unsigned RING_WORDS = 1024,
    parameter int unsigned MAX_FRAME_WORDS = (MAX_PAYLOAD_BYTES - PKT_HDR_BYTES) / 4,
    parameter int unsigned DESC_DEPTH = 128,
    parameter int unsigned TIME_W = 32,
    localparam int unsigned LEN_W = $clog2(MAX_FRAME_WORDS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [TIME_W-1:0] i_now,

    // Line events
    input logic          i_capture,
    input pkt_hdr_t      i_hdr,
    input logic          i_field_valid,
    input line_field_t   i_field,
    input logic          i_vrd_valid,
    input line_verdict_t i_vrd,

    // Queue state
    output logic                  o_empty,
    output logic                  o_can_capture,
    output seq_t                  o_head_seq,
    output msg_idx_t              o_head_count,
    output logic                  o_head_good,
    output logic     [ LEN_W-1:0] o_head_len,
    output logic     [TIME_W-1:0] o_head_age,
    output seq_t                  o_tail_seq,
    output logic                  o_cap_is_head,
    output logic                  o_vrd_bad,
    output verdict_e              o_vrd_code,
    input  logic                  i_pop,

    // Extractor read of the head packet
    input  logic                   i_rd_en,
    input  logic       [LEN_W-1:0] i_rd_offset,
    output ring_word_t             o_rd_data
);

  localparam int unsigned RING_AW = $clog2(RING_WORDS);
  localparam int unsigned RING_PTR_W = RING_AW + 1;
  localparam int unsigned DESC_AW = $clog2(DESC_DEPTH);
  localparam int unsigned DESC_CNT_W = DESC_AW + 1;
  localparam logic [DESC_CNT_W-1:0] ONE_DESC = 1;
  localparam int unsigned WORDS_PER_MSG = BBO_BYTES / 4;
  localparam int unsigned RESERVE_W = MSG_IDX_W + unsigned'($clog2(WORDS_PER_MSG));

  // Pointers wrap at the array size, so both sizes must be powers of two
  if ((RING_WORDS != 2 ** RING_AW) || (DESC_DEPTH < 2) || (DESC_DEPTH != 2 ** DESC_AW)) begin : g_size_check
    $error("ut_standby_buffer: ring and queue sizes must be powers of two");
  end

  // Descriptors, the sequences in a RAM
  msg_idx_t desc_count_r[DESC_DEPTH];
  logic [RING_PTR_W-1:0] desc_start_r[DESC_DEPTH];
  logic [LEN_W-1:0] desc_len_r[DESC_DEPTH];
  logic [DESC_DEPTH-1:0] desc_good_r;
  logic [TIME_W-1:0] desc_good_at_r[DESC_DEPTH];

  logic [DESC_AW-1:0] head_r;
  logic [DESC_AW-1:0] tail_r;
  logic [DESC_CNT_W-1:0] count_r;
  logic [RING_PTR_W-1:0] wr_ptr_r;

  // Capture in progress, always the tail descriptor
  logic cap_active_r;
  line_frame_id_t cap_fid_r;
  logic [DESC_AW-1:0] cap_idx_r;
  logic [LEN_W-1:0] cap_reserve_r;
  logic [LEN_W-1:0] cap_len_r;
  logic [RING_PTR_W-1:0] cap_start_r;
  logic cap_overflow_r;

  // Copies of the head descriptor and of the last two tail sequences
  seq_t hd_seq_r;
  msg_idx_t hd_count_r;
  logic [RING_PTR_W-1:0] hd_start_r;
  logic [LEN_W-1:0] hd_len_r;
  logic hd_good_r;
  logic [TIME_W-1:0] hd_age_r;
  logic [TIME_W-1:0] next_good_at_r;
  seq_t tail_seq_r;
  seq_t prev_tail_seq_r;

  // Sequences of the next head and of the one after it
  seq_t next_seq_r;
  logic seq_wr_last_r;
  logic [DESC_AW-1:0] seq_waddr_last_r;
  seq_t seq_wdata_last_r;
  logic [DESC_AW-1:0] seq_raddr;
  seq_t seq_rdata;
  seq_t third_seq;
  logic cap_to_next;
  seq_t next_seq_nxt;

  // Head descriptor after this cycle's pop and writes
  logic [DESC_AW-1:0] head_next;
  logic [DESC_AW-1:0] head_plus;
  logic cap_at_head;
  logic cap_at_plus;
  logic cap_at_next;
  logic cap_to_head;
  logic len_to_head;
  logic vrd_to_head;
  seq_t hd_seq_nxt;
  msg_idx_t hd_count_nxt;
  logic [RING_PTR_W-1:0] hd_start_nxt;
  logic [LEN_W-1:0] hd_len_nxt;
  logic hd_good_nxt;

  // Words reserved for a frame: its message count at the largest message size
  logic [RESERVE_W-1:0] reserve_full;
  logic [LEN_W-1:0] reserve;

  // Head age and the next head's verdict time in the next cycle, for each
  // outcome of the pop
  localparam logic [TIME_W-1:0] AGE_FRESH = 1;
  logic [DESC_AW-1:0] head_after;
  logic cap_at_after;
  logic [TIME_W-1:0] age_popped;
  logic [TIME_W-1:0] age_kept;
  logic [TIME_W-1:0] hd_age_nxt;
  logic [TIME_W-1:0] next_at_popped;
  logic [TIME_W-1:0] next_at_kept;
  logic [TIME_W-1:0] next_good_at_nxt;

  logic [RING_PTR_W-1:0] used;
  logic write_en;
  logic vrd_hit;
  logic vrd_bad;
  logic pop_same;
  ring_word_t wr_word;
  logic [RING_AW-1:0] rd_ptr;

  assign used = (count_r == '0) ? '0 : wr_ptr_r - hd_start_r;

  assign o_empty = (count_r == '0);
  assign reserve_full = RESERVE_W'(i_hdr.count) * RESERVE_W'(WORDS_PER_MSG);
  assign reserve = (32'(reserve_full) > MAX_FRAME_WORDS) ? LEN_W'(MAX_FRAME_WORDS) :
                                                           LEN_W'(reserve_full);
  assign o_can_capture = (32'(count_r) < DESC_DEPTH) && (32'(used) + 32'(reserve) <= RING_WORDS);
  assign o_head_seq = hd_seq_r;
  assign o_head_count = hd_count_r;
  assign o_head_good = hd_good_r;
  assign o_head_len = hd_len_r;
  assign o_head_age = hd_age_r;
  assign o_tail_seq = tail_seq_r;
  assign o_cap_is_head = cap_active_r && (count_r == ONE_DESC);

  // Words beyond the reservation are dropped and the frame is then bad, which
  // the parser's message count check reports anyway
  assign write_en = cap_active_r && i_field_valid && (cap_len_r < cap_reserve_r);
  assign vrd_hit = cap_active_r && i_vrd_valid;
  assign vrd_bad = vrd_hit && ((i_vrd.verdict != VRD_GOOD) || cap_overflow_r);
  assign o_vrd_bad = vrd_bad;
  assign o_vrd_code = (i_vrd.verdict == VRD_GOOD) ? VRD_MSG_COUNT : i_vrd.verdict;

  // A pop of the head that is also the capture being removed counts once
  assign pop_same = i_pop && vrd_bad && (count_r == ONE_DESC);

  assign wr_word.msg_idx = i_field.msg_idx;
  assign wr_word.mtype = i_field.mtype;
  assign wr_word.field = i_field.field;
  assign wr_word.last = i_field.last;
  assign wr_word.data = i_field.data;

  assign rd_ptr = hd_start_r[RING_AW-1:0] + RING_AW'(i_rd_offset);

  // Ring
  ut_ram_1r1w #(
      .DEPTH(RING_WORDS),
      .WIDTH(RING_WORD_W)
  ) u_ring (
      .i_clk  (i_clk),
      .i_wen  (write_en),
      .i_waddr(wr_ptr_r[RING_AW-1:0]),
      .i_wdata(wr_word),
      .i_ren  (i_rd_en),
      .i_raddr(rd_ptr),
      .o_rdata(o_rd_data)
  );

  // Descriptor contents. The verdict time is also written at capture, only
  // so that the head age always follows its descriptor.
  always_ff @(posedge i_clk) begin
    if (i_capture) begin
      desc_count_r[tail_r] <= i_hdr.count;
      desc_start_r[tail_r] <= wr_ptr_r;
      desc_len_r[tail_r] <= '0;
      desc_good_at_r[tail_r] <= i_now;
    end
    if (write_en) begin
      desc_len_r[cap_idx_r] <= cap_len_r + 1'b1;
    end
    if (vrd_hit) begin
      desc_good_at_r[cap_idx_r] <= i_now;
    end
  end

  // Head copy: the next head descriptor with this cycle's writes applied.
  // A capture becomes the head when the queue is empty after the pop.
  assign head_plus   = head_r + 1'b1;
  assign head_next   = i_pop ? head_plus : head_r;
  assign cap_at_head = (cap_idx_r == head_r);
  assign cap_at_plus = (cap_idx_r == head_plus);
  assign cap_at_next = i_pop ? cap_at_plus : cap_at_head;
  assign cap_to_head = i_capture && (count_r == DESC_CNT_W'(i_pop));
  assign len_to_head = write_en && cap_at_next;
  assign vrd_to_head = vrd_hit && cap_at_next;

  always_comb begin
    if (i_pop) begin
      hd_seq_nxt   = next_seq_r;
      hd_count_nxt = desc_count_r[head_plus];
      hd_start_nxt = desc_start_r[head_plus];
      hd_len_nxt   = desc_len_r[head_plus];
      hd_good_nxt  = desc_good_r[head_plus];
    end else begin
      hd_seq_nxt   = hd_seq_r;
      hd_count_nxt = hd_count_r;
      hd_start_nxt = hd_start_r;
      hd_len_nxt   = hd_len_r;
      hd_good_nxt  = hd_good_r;
    end
    if (cap_to_head) begin
      hd_seq_nxt   = i_hdr.seq;
      hd_count_nxt = i_hdr.count;
      hd_start_nxt = wr_ptr_r;
      hd_len_nxt   = '0;
      hd_good_nxt  = 1'b0;
    end
    if (len_to_head) begin
      hd_len_nxt = cap_len_r + 1'b1;
    end
    if (vrd_to_head) begin
      hd_good_nxt = !vrd_bad;
    end
  end

  // Head age. The time steps by one every cycle, so a head that stays ages
  // by one, and a head whose capture or verdict is written now is 1 in the
  // next cycle. A popped head's age comes from the next head's verdict time,
  // which is kept in a register so that no queue read comes before the
  // subtraction. Both outcomes of the pop are formed without it, because
  // the pop comes late in the cycle.
  assign age_popped = ((i_capture && (count_r == ONE_DESC)) || (vrd_hit && cap_at_plus)) ?
      AGE_FRESH : i_now - next_good_at_r + AGE_FRESH;
  assign age_kept = ((i_capture && (count_r == '0)) || (vrd_hit && cap_at_head)) ?
      AGE_FRESH : hd_age_r + AGE_FRESH;
  assign hd_age_nxt = i_pop ? age_popped : age_kept;

  // Next head's verdict time, with this cycle's writes applied
  assign head_after = head_r + DESC_AW'(2);
  assign cap_at_after = (cap_idx_r == head_after);
  assign next_at_popped =
      ((i_capture && (count_r == DESC_CNT_W'(2))) || (vrd_hit && cap_at_after)) ?
      i_now : desc_good_at_r[head_after];
  assign next_at_kept = ((i_capture && (count_r == ONE_DESC)) || (vrd_hit && cap_at_plus)) ?
      i_now : next_good_at_r;
  assign next_good_at_nxt = i_pop ? next_at_popped : next_at_kept;

  // Sequence RAM, read two entries past the next head in every cycle. The
  // read of the entry written in the same cycle is forwarded a cycle later.
  assign seq_raddr = head_next + DESC_AW'(2);

  ut_ram_1r1w #(
      .DEPTH(DESC_DEPTH),
      .WIDTH(SEQ_W)
  ) u_seq (
      .i_clk  (i_clk),
      .i_wen  (i_capture),
      .i_waddr(tail_r),
      .i_wdata(i_hdr.seq),
      .i_ren  (1'b1),
      .i_raddr(seq_raddr),
      .o_rdata(seq_rdata)
  );

  assign third_seq = (seq_wr_last_r && (seq_waddr_last_r == head_r + DESC_AW'(2))) ?
      seq_wdata_last_r : seq_rdata;
  assign cap_to_next = i_capture && (count_r == DESC_CNT_W'(1) + DESC_CNT_W'(i_pop));

  always_comb begin
    if (cap_to_next) begin
      next_seq_nxt = i_hdr.seq;
    end else if (i_pop) begin
      next_seq_nxt = third_seq;
    end else begin
      next_seq_nxt = next_seq_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_seq_r <= '0;
      seq_wr_last_r <= 1'b0;
      seq_waddr_last_r <= '0;
      seq_wdata_last_r <= '0;
    end else begin
      next_seq_r <= next_seq_nxt;
      seq_wr_last_r <= i_capture;
      seq_waddr_last_r <= tail_r;
      seq_wdata_last_r <= i_hdr.seq;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hd_seq_r <= '0;
      hd_count_r <= '0;
      hd_start_r <= '0;
      hd_len_r <= '0;
      hd_good_r <= 1'b0;
      hd_age_r <= '0;
      next_good_at_r <= '0;
      tail_seq_r <= '0;
      prev_tail_seq_r <= '0;
    end else begin
      hd_seq_r <= hd_seq_nxt;
      hd_count_r <= hd_count_nxt;
      hd_start_r <= hd_start_nxt;
      hd_len_r <= hd_len_nxt;
      hd_good_r <= hd_good_nxt;
      hd_age_r <= hd_age_nxt;
      next_good_at_r <= next_good_at_nxt;

      // Only the capture can be removed, and the next removal needs a new
      // capture first, so one earlier tail sequence is enough
      if (i_capture) begin
        tail_seq_r <= i_hdr.seq;
        prev_tail_seq_r <= tail_seq_r;
      end else if (vrd_bad) begin
        tail_seq_r <= prev_tail_seq_r;
      end
    end
  end

  // Queue pointers and capture state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      tail_r <= '0;
      count_r <= '0;
      wr_ptr_r <= '0;
      desc_good_r <= '0;
      cap_active_r <= 1'b0;
      cap_fid_r <= '0;
      cap_idx_r <= '0;
      cap_reserve_r <= '0;
      cap_len_r <= '0;
      cap_start_r <= '0;
      cap_overflow_r <= 1'b0;
    end else begin
      if (cap_active_r && i_field_valid && !write_en) begin
        cap_overflow_r <= 1'b1;
      end

      if (write_en) begin
        wr_ptr_r  <= wr_ptr_r + 1'b1;
        cap_len_r <= cap_len_r + 1'b1;
      end

      // Head pop and tail removal
      if (pop_same) begin
        head_r  <= head_r + 1'b1;
        count_r <= count_r - 1'b1;
      end else begin
        if (i_pop) begin
          head_r <= head_r + 1'b1;
        end
        if (vrd_bad) begin
          tail_r   <= tail_r - 1'b1;
          wr_ptr_r <= cap_start_r;
        end
        count_r <= count_r - DESC_CNT_W'(i_pop) - DESC_CNT_W'(vrd_bad);
      end

      // Verdict of the capture
      if (vrd_hit) begin
        cap_active_r <= 1'b0;
        desc_good_r[cap_idx_r] <= !vrd_bad;
      end

      // Popping the capture's own descriptor ends the capture
      if (i_pop && o_cap_is_head) begin
        cap_active_r <= 1'b0;
      end

      // New capture at the tail
      if (i_capture) begin
        tail_r <= tail_r + 1'b1;
        count_r <= count_r + 1'b1 - DESC_CNT_W'(i_pop);
        cap_active_r <= 1'b1;
        cap_fid_r <= i_hdr.frame_id;
        cap_idx_r <= tail_r;
        cap_reserve_r <= reserve;
        cap_len_r <= '0;
        cap_start_r <= wr_ptr_r;
        cap_overflow_r <= 1'b0;
        desc_good_r[tail_r] <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  a_capture_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_capture |-> o_can_capture)
  else $error("ut_standby_buffer: capture without room");

  a_capture_after_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_capture |-> !cap_active_r)
  else $error("ut_standby_buffer: header while a capture is open");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DESC_DEPTH)
  else $error("ut_standby_buffer: descriptor queue overrun");

  a_pop_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> (count_r != '0))
  else $error("ut_standby_buffer: pop of an empty queue");

  a_field_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (cap_active_r && i_field_valid) |-> (i_field.frame_id == cap_fid_r))
  else $error("ut_standby_buffer: field of another frame during capture");

  a_vrd_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      vrd_hit |-> (i_vrd.frame_id == cap_fid_r))
  else $error("ut_standby_buffer: verdict of another frame during capture");

  // A frame over the Ethernet maximum may bring more words; only those
  // within the reservation are written
  a_frame_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_en |-> (32'(cap_len_r) < MAX_FRAME_WORDS))
  else $error("ut_standby_buffer: ring write past the largest frame");

  a_ring_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(used) <= RING_WORDS)
  else $error("ut_standby_buffer: ring overrun");

  a_read_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_en |-> ((count_r != '0) && (i_rd_offset < hd_len_r)))
  else $error("ut_standby_buffer: read beyond the words written");

  a_head_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (count_r != '0) |-> (hd_count_r == desc_count_r[head_r]) &&
      (hd_start_r == desc_start_r[head_r]) && (hd_len_r == desc_len_r[head_r]) &&
      (hd_good_r == desc_good_r[head_r]) && (hd_age_r == i_now - desc_good_at_r[head_r]))
  else $error("ut_standby_buffer: head copy differs from the head descriptor");

  a_next_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (count_r > DESC_CNT_W'(1)) |-> (next_good_at_r == desc_good_at_r[head_plus]))
  else $error("ut_standby_buffer: next head's verdict time differs from its descriptor");

  // The head age counts on from the time of the last cycle
  logic [TIME_W-1:0] now_last_r;
  logic run_last_r;

  always_ff @(posedge i_clk) begin
    now_last_r <= i_now;
    run_last_r <= i_rst_n;
  end

  a_time_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_last_r |-> (i_now == now_last_r + 1'b1))
  else $error("ut_standby_buffer: time did not step by one");

  a_tail_above_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (count_r > DESC_CNT_W'(1)) |-> (tail_seq_r > hd_seq_r) && (next_seq_r > hd_seq_r))
  else $error("ut_standby_buffer: sequence copies out of order");

  a_capture_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cap_active_r |-> (cap_len_r == desc_len_r[cap_idx_r]) &&
      (cap_start_r == desc_start_r[cap_idx_r]))
  else $error("ut_standby_buffer: capture copies differ from the capture descriptor");
`endif

endmodule

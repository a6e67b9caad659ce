// Feed line driver: plays stimulus frames with valid gaps or at 10GbE line rate
module ut_feed_bfm
  import ut_pkg::*;
  import ut_tb_pkg::*;
#(
    parameter int unsigned LINE = 0
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    output logic              o_valid,
    output logic [FEED_W-1:0] o_data,
    output logic [KEEP_W-1:0] o_keep,
    output logic              o_last,
    output logic              o_err
);

  tb_frame queue[$];
  tb_frame scheduled[$];
  cycle_t base_cycle;
  cycle_t next_free;
  int unsigned skew;
  int unsigned credit;
  int unsigned sent_frames;
  tb_frame playing;
  int unsigned word_index;
  int unsigned mark_index;

  initial begin
    o_valid = 1'b0;
    o_data = '0;
    o_keep = '0;
    o_last = 1'b0;
    o_err = 1'b0;
    base_cycle = 0;
    next_free = 0;
    skew = 0;
    credit = 0;
    sent_frames = 0;
    playing = null;
  end

  function automatic void load(tb_frame frames[$], cycle_t base);
    base_cycle = base;
    foreach (frames[i]) queue.push_back(frames[i]);
  endfunction

  function automatic bit idle();
    return queue.size() == 0 && scheduled.size() == 0 && playing == null;
  endfunction

  function automatic void flush();
    queue.delete();
    scheduled.delete();
  endfunction

  // Word cycles are fixed when a frame is scheduled, so that the model can
  // take the whole frame before its first word reaches the port
  function automatic void schedule_frame(tb_frame f, cycle_t earliest);
    cycle_t t = earliest;
    f.word_cycle.delete();
    if (f.pace == PACE_LINE_RATE) begin
      for (int unsigned i = 0; i < IFG_WORDS; i++) begin
        while (credit < WORD_COST) begin
          credit += LINE_CREDIT;
          t++;
        end
        credit -= WORD_COST;
      end
    end else begin
      t += f.ifg;
    end
    for (int unsigned i = 0; i < f.word.size(); i++) begin
      if (f.pace == PACE_LINE_RATE) begin
        while (credit < WORD_COST) begin
          credit += LINE_CREDIT;
          t++;
        end
        credit -= WORD_COST;
      end else begin
        t++;
        if (f.pace != PACE_FULL && i != 0) while ($urandom_range(999) < f.pace) t++;
      end
      f.word_cycle.push_back(t);
    end
    f.start_cycle = f.word_cycle[0];
    f.end_cycle = f.word_cycle[f.word_cycle.size()-1];
    next_free = f.end_cycle;
  endfunction

  // Schedule ahead of the port so that frames reach the model early
  always @(posedge i_clk) begin
    while (queue.size() != 0 && scheduled.size() < 2) begin
      automatic tb_frame f = queue.pop_front();
      automatic cycle_t earliest = base_cycle + f.at + skew;
      if (earliest < next_free) earliest = next_free;
      if (earliest < now + 2) earliest = now + 2;
      schedule_frame(f, earliest);
      scheduled.push_back(f);
      frames_scheduled.push_back(f);
    end
  end

  // Port
  always @(posedge i_clk) begin
    if (playing == null && scheduled.size() != 0 && scheduled[0].word_cycle[0] == now + 1) begin
      playing = scheduled.pop_front();
      word_index = 0;
      mark_index = 0;
    end
    if (playing != null && playing.word_cycle[word_index] == now + 1) begin
      o_valid <= 1'b1;
      o_data <= playing.word[word_index];
      o_keep <= playing.keep_of(word_index);
      o_last <= (word_index + 1 == playing.word.size());
      o_err <= (word_index + 1 == playing.word.size()) ? playing.err : 1'b0;
      while (mark_index < playing.mark_offset.size() &&
             playing.mark_offset[mark_index] / 4 == word_index) begin
        record_mark(playing, playing.mark_idx[mark_index], playing.mark_offset[mark_index], now + 1);
        mark_index++;
      end
      word_index++;
      if (word_index == playing.word.size()) begin
        finish_frame(playing);
        playing = null;
      end
    end else begin
      o_valid <= 1'b0;
      o_data <= $urandom();
      o_keep <= 4'($urandom());
      o_last <= 1'($urandom());
      o_err <= 1'($urandom());
    end
  end

  function automatic void record_mark(tb_frame f, int unsigned msg_idx, int unsigned offset,
                                      cycle_t cycle);
    logic [SEQ_W+MSG_IDX_W-1:0] key = msg_key(f.seq, msg_idx);
    cycle_t first = f.word_cycle[(offset - ASK_PX_LAST) / 4];
    message_is_bbo[key] = 1;
    if (!decisive_cycle.exists(key) || decisive_cycle[key] > cycle) decisive_cycle[key] = cycle;
    if (!msg_first_cycle.exists(key) || msg_first_cycle[key] > first) msg_first_cycle[key] = first;
  endfunction

  function automatic void finish_frame(tb_frame f);
    sent_frames++;
    if (f.end_cycle >= reset_start_cycle && f.start_cycle <= reset_end_cycle) f.cut_by_reset = 1;
    if (!f.good()) begin
      foreach (f.mark_idx[i]) begin
        logic [SEQ_W+MSG_IDX_W-1:0] key = msg_key(f.seq, f.mark_idx[i]);
        cycle_t at = f.word_cycle[f.mark_offset[i] / 4];
        if (!bad_decisive_cycle.exists(key) || bad_decisive_cycle[key] > at)
          bad_decisive_cycle[key] = at;
        if (!bad_end_cycle.exists(key) || bad_end_cycle[key] < f.end_cycle)
          bad_end_cycle[key] = f.end_cycle;
      end
    end
    if (f.good()) begin
      if (!good_end_cycle.exists(f.seq) || good_end_cycle[f.seq] > f.end_cycle)
        good_end_cycle[f.seq] = f.end_cycle;
      foreach (f.mark_idx[i]) begin
        logic [SEQ_W+MSG_IDX_W-1:0] key = msg_key(f.seq, f.mark_idx[i]);
        cycle_t at = f.word_cycle[f.mark_offset[i] / 4];
        if (!good_decisive_cycle.exists(key) || good_decisive_cycle[key] > at) begin
          good_decisive_cycle[key] = at;
          good_start_cycle[key] = f.start_cycle;
          good_header_cycle[key] = f.word_cycle[(f.mark_offset[i] - ASK_PX_LAST + 3) / 4];
        end
      end
    end
    frames_done.push_back(f);
  endfunction

endmodule

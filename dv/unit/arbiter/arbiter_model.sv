// Reference model of the arbiter's ordering rules at packet level
package arbiter_model_pkg;
  import ut_pkg::*;

  // Packet contents, the same on both lines
  function automatic int unsigned msg_words(msg_type_e mtype);
    case (mtype)
      MSG_BBO: return BBO_BYTES / 4;
      MSG_TRADE: return TRADE_BYTES / 4;
      MSG_STATUS: return STATUS_BYTES / 4;
      default: return HEARTBEAT_BYTES / 4;
    endcase
  endfunction

  function automatic logic [31:0] mix(logic [63:0] a, int unsigned b, int unsigned c);
    logic [63:0] h;
    h = a * 64'h9E3779B97F4A7C15 + 64'(b) * 64'hC2B2AE3D27D4EB4F + 64'(c) * 64'h165667B19E3779F9;
    h = h ^ (h >> 29);
    h = h * 64'hBF58476D1CE4E5B9;
    return h[63:32] ^ h[31:0];
  endfunction

  class packet_book;
    int unsigned msgs_of[longint unsigned];
    int unsigned default_msgs;
    bit all_bbo;

    function new();
      default_msgs = 0;
      all_bbo = 0;
    endfunction

    function int unsigned msg_count(seq_t seq);
      if (msgs_of.exists(seq)) return msgs_of[seq];
      if (default_msgs != 0) return default_msgs;
      return 1 + (mix(seq, 1, 2) % 4);
    endfunction

    function msg_type_e msg_type(seq_t seq, int unsigned msg);
      if (all_bbo) return MSG_BBO;
      case (mix(
          seq, msg, 3
      ) % 4)
        0: return MSG_TRADE;
        1: return MSG_STATUS;
        2: return MSG_HEARTBEAT;
        default: return MSG_BBO;
      endcase
    endfunction

    // Every message word of a packet, as the arbiter must forward it
    function void words(seq_t seq, ref line_field_t fields[$]);
      line_field_t f;
      msg_type_e   t;
      fields.delete();
      for (int unsigned m = 0; m < msg_count(seq); m++) begin
        t = msg_type(seq, m);
        for (int unsigned w = 0; w < msg_words(t); w++) begin
          f = '0;
          f.msg_idx = msg_idx_t'(m);
          f.mtype = t;
          f.field = field_t'(w);
          f.last = (w == msg_words(t) - 1);
          f.data = mix(seq, m, w + 16);
          fields.push_back(f);
        end
      end
    endfunction
  endclass

  // One frame as a line delivered it
  typedef struct {
    int line;
    seq_t hdr_seq;
    seq_t real_seq;
    verdict_e verdict;
    longint hdr_cycle;
    bit in_order;
  } copy_t;

  // Ledger of every delivered copy and the outcome the rules predict
  class ledger;
    copy_t copies[$];
    seq_t max_good[2];
    bit any_good[2];

    function void clear();
      copies.delete();
      any_good = '{0, 0};
    endfunction

    // A good copy above every earlier good header of its line cannot be
    // refused by the line-order rule, because the queue tail is one of those
    function void add(int line, seq_t hdr_seq, seq_t real_seq, verdict_e verdict, longint cycle);
      copy_t c;
      c.line = line;
      c.hdr_seq = hdr_seq;
      c.real_seq = real_seq;
      c.verdict = verdict;
      c.hdr_cycle = cycle;
      c.in_order = !any_good[line] || (hdr_seq > max_good[line]);
      copies.push_back(c);
      if (verdict == VRD_GOOD && (!any_good[line] || hdr_seq > max_good[line])) begin
        max_good[line] = hdr_seq;
        any_good[line] = 1;
      end
    endfunction

    // Earliest cycle at which a good, in-order copy of the sequence arrived
    function longint first_good(seq_t seq);
      longint t;
      t = -1;
      foreach (copies[i]) begin
        if (copies[i].verdict == VRD_GOOD && copies[i].in_order && copies[i].hdr_seq == seq &&
            (t < 0 || copies[i].hdr_cycle < t)) begin
          t = copies[i].hdr_cycle;
        end
      end
      return t;
    endfunction

    function bit delivered_good(seq_t seq);
      return first_good(seq) >= 0;
    endfunction

    // A withdrawn packet must come from a delivered frame with that header and verdict
    function bit has_bad_copy(seq_t hdr_seq, verdict_e verdict);
      foreach (copies[i]) begin
        if (copies[i].hdr_seq == hdr_seq && copies[i].verdict == verdict) return 1;
      end
      return 0;
    endfunction

    function seq_t highest_good();
      seq_t h;
      h = '0;
      foreach (copies[i]) begin
        if (copies[i].verdict == VRD_GOOD && copies[i].in_order && copies[i].hdr_seq > h) begin
          h = copies[i].hdr_seq;
        end
      end
      return h;
    endfunction
  endclass

endpackage

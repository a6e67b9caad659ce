// Line parser. Each frame's Ethernet, 802.1Q, IPv4 and UDP headers are checked
// as the words stream in, and the first failed check drops the frame. A frame
// that passes gets a header pulse at its message count, then every message
// field one cycle after the port word that completes it, then one verdict at
// its last word. Nothing is buffered, so faults found at the frame end show
// only in the verdict.
module ut_rx_parser
  import ut_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    input  logic          [FEED_W-1:0] i_data,
    input  logic          [KEEP_W-1:0] i_keep,
    input  logic                       i_last,
    input  logic                       i_err,
    input  line_cfg_t                  i_cfg,
    input  logic                       i_init_done,
    output logic                       o_hdr_valid,
    output pkt_hdr_t                   o_hdr,
    output logic                       o_field_valid,
    output line_field_t                o_field,
    output logic                       o_vrd_valid,
    output line_verdict_t              o_vrd,
    output logic                       o_drop_valid,
    output drop_e                      o_drop_reason,
    output logic                       o_frame_done,
    output logic                       o_frame_bad,
    output logic                       o_frame_long
);

  // Word positions. Ethernet words count from the frame start and stop on the
  // EtherType word while a tag is skipped. IP words count from that word, and
  // UDP words from the one holding the IP header's last two bytes.
  localparam int unsigned CNT_W = 4;
  localparam logic [CNT_W-1:0] ETH_TYPE_WORD = 4'd3;
  localparam logic [CNT_W-1:0] IP_LEN_WORD = 4'd1;
  localparam logic [CNT_W-1:0] IP_FRAG_WORD = 4'd2;
  localparam logic [CNT_W-1:0] IP_GROUP_WORD = 4'd5;
  localparam logic [CNT_W-1:0] UDP_PORT_WORD = 4'd1;
  localparam logic [CNT_W-1:0] UDP_SEQ_LO_WORD = 4'd2;
  localparam logic [CNT_W-1:0] UDP_SEQ_MID_WORD = 4'd3;
  localparam logic [CNT_W-1:0] UDP_COUNT_WORD = 4'd4;
  localparam logic [CNT_W-1:0] UDP_LAST_WORD = 4'd6;

  localparam int unsigned LEN_W = 16;
  localparam int unsigned CSUM_W = 21;
  localparam int unsigned RUNT_WORDS = MIN_FRAME_BYTES / KEEP_W;
  localparam int unsigned WORDS_W = $clog2(RUNT_WORDS + 1);
  // The IP total length's word ends 6 bytes into the IP header and the FCS adds
  // 4, so the bytes owed after that word are the total less 2, tag or not
  localparam logic [LEN_W-1:0] LEN_SKEW = 2;
  localparam logic [LEN_W-1:0] MIN_UDP_LEN = LEN_W'(UDP_HDR_BYTES + PKT_HDR_BYTES);
  // Longest frame, FCS included, in whole words before its last word and
  // bytes on the last word (1518 bytes untagged, 1522 with a tag)
  localparam int unsigned FRAME_WORDS_W = 10;
  localparam int unsigned LONG_LIMIT_BYTES = MAX_FRAME_BYTES - VLAN_TAG_BYTES;
  localparam logic [FRAME_WORDS_W-1:0] LONG_WORDS = FRAME_WORDS_W'(LONG_LIMIT_BYTES / KEEP_W);
  localparam logic [FRAME_WORDS_W-1:0] LONG_WORDS_TAGGED = FRAME_WORDS_W'(MAX_FRAME_BYTES / KEEP_W);
  localparam logic [2:0] LONG_LAST_BYTES = 3'(LONG_LIMIT_BYTES % KEEP_W);
  localparam logic [3:0] IP_VERSION = 4'd4;
  localparam logic [3:0] MIN_IHL = 4'd5;

  typedef enum logic [2:0] {
    PH_ETH,
    PH_IP,
    PH_UDP,
    PH_MSG,
    PH_TAIL,
    PH_DROP
  } phase_e;

  // Frame state
  phase_e phase_r, phase_nxt;
  logic [CNT_W-1:0] cnt_r, cnt_nxt;
  logic tagged_r, tagged_nxt;
  logic hdr_done_r, hdr_done_nxt;
  logic [WORDS_W-1:0] words_r, words_nxt;
  logic [FRAME_WORDS_W-1:0] frame_words_r, frame_words_nxt;
  logic at_limit_r, at_limit_nxt;
  logic over_limit_r, over_limit_nxt;
  logic [15:0] prev_hi_r;
  line_cfg_t cfg_r, cfg_nxt;
  line_frame_id_t frame_id_r, frame_id_nxt;

  // Header state
  logic [3:0] ihl_r, ihl_nxt;
  logic [CSUM_W-1:0] csum_r, csum_nxt;
  logic [LEN_W-1:0] ip_total_r, ip_total_nxt;
  logic [LEN_W-1:0] need_r, need_nxt;
  logic [LEN_W-1:0] udp_len_r, udp_len_nxt;
  logic udp_err_r, udp_err_nxt;
  logic [15:0] seq_lo_r, seq_lo_nxt;
  logic [31:0] seq_mid_r, seq_mid_nxt;

  // Message walk
  msg_idx_t count_r, count_nxt;
  msg_idx_t msg_idx_r, msg_idx_nxt;
  logic [LEN_W-1:0] remaining_r, remaining_nxt;
  field_t field_r, field_nxt;
  field_t last_field_r, last_field_nxt;
  msg_type_e mtype_r, mtype_nxt;
  logic fmt_err_r, fmt_err_nxt;
  logic cnt_err_r, cnt_err_nxt;

  // Word decode
  logic first;
  logic [KEEP_W-1:1] lane_ok;
  logic [2:0] last_bytes;
  logic [15:0] lo_half;
  logic [15:0] hi_half;
  logic [15:0] type_or_tpid;
  logic [11:0] vid;
  logic tag_word;
  logic tagged_allowed;
  logic untagged_allowed;
  logic [31:0] dst_ip;
  logic group_hit;
  logic csum_good;
  logic [CSUM_W-1:0] csum_sum;
  msg_type_e slot_type;
  logic [LEN_W-1:0] slot_len;
  logic [LEN_W-1:0] type_len;
  logic [LEN_W:0] udp_expect;
  logic crc_good;
  logic runt;
  logic trunc;
  logic too_long;
  logic [FRAME_WORDS_W-1:0] limit_words;

  // Word results
  logic drop_now;
  drop_e drop_why;
  logic hdr_now;
  logic field_now;
  logic field_last;
  logic fmt_now;
  logic cnt_now;
  logic walk_end_now;
  logic vrd_now;
  verdict_e vrd_why;

  assign first   = (phase_r == PH_ETH) && (cnt_r == '0);
  assign lo_half = i_data[15:0];
  assign hi_half = i_data[31:16];

  // Lanes past keep are absent on the last word only. Lane 0 is always there.
  always_comb begin
    for (int unsigned l = 1; l < KEEP_W; l++) begin
      lane_ok[l] = !i_last || i_keep[l];
    end
  end

  always_comb begin
    casez (i_keep)
      4'b1???: last_bytes = 3'd4;
      4'b01??: last_bytes = 3'd3;
      4'b001?: last_bytes = 3'd2;
      default: last_bytes = 3'd1;
    endcase
  end

  // Ethernet and VLAN decode, network byte order
  assign type_or_tpid = {i_data[7:0], i_data[15:8]};
  assign vid = {i_data[19:16], i_data[31:24]};
  assign tag_word = !tagged_r && (type_or_tpid == ETHERTYPE_VLAN);
  assign tagged_allowed = (cfg_r.vlan_mode == VLAN_REQUIRED) || (cfg_r.vlan_mode == VLAN_OPTIONAL);
  assign untagged_allowed = (cfg_r.vlan_mode != VLAN_REQUIRED);

  // Group filter on the destination address
  assign dst_ip = {prev_hi_r[7:0], prev_hi_r[15:8], i_data[7:0], i_data[15:8]};

  always_comb begin
    group_hit = 1'b0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      if (cfg_r.group_valid[g] && (cfg_r.group_addr[g] == dst_ip)) begin
        group_hit = 1'b1;
      end
    end
  end

  // Header checksum. The halves are summed byte-swapped, which the ones'
  // complement sum allows. The folded sum is all ones exactly when the low 16
  // bits equal the complement of the carries, as the carries stay under 32.
  assign csum_sum   = csum_r + CSUM_W'(lo_half);
  assign csum_good  = (csum_sum[15:0] == ~{11'd0, csum_sum[CSUM_W-1:16]});

  // UDP length implied by the IP header, with a borrow when the total is short
  assign udp_expect = {1'b0, ip_total_r} - {11'd0, ihl_r, 2'b00};

  // Message slot decode
  assign slot_type  = msg_type_e'(prev_hi_r[7:0]);
  assign slot_len   = lo_half;

  always_comb begin
    case (slot_type)
      MSG_BBO: type_len = LEN_W'(BBO_BYTES);
      MSG_TRADE: type_len = LEN_W'(TRADE_BYTES);
      MSG_STATUS: type_len = LEN_W'(STATUS_BYTES);
      MSG_HEARTBEAT: type_len = LEN_W'(HEARTBEAT_BYTES);
      default: type_len = '0;
    endcase
  end

  // Frame end checks
  ut_crc32 u_crc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_first(first),
      .i_data (i_data),
      .i_keep (i_keep),
      .i_last (i_last),
      .o_good (crc_good)
  );

  assign runt = first || (words_r < WORDS_W'(RUNT_WORDS - 1)) ||
                ((words_r == WORDS_W'(RUNT_WORDS - 1)) && (last_bytes != 3'(KEEP_W)));
  assign trunc = need_r > LEN_W'(last_bytes);

  // Words before the last against the limit, registered with the count
  assign limit_words = tagged_nxt ? LONG_WORDS_TAGGED : LONG_WORDS;
  assign too_long = !first && (over_limit_r || (at_limit_r && (last_bytes > LONG_LAST_BYTES)));

  always_comb begin
    phase_nxt = phase_r;
    cnt_nxt = cnt_r;
    tagged_nxt = tagged_r;
    hdr_done_nxt = hdr_done_r;
    words_nxt = words_r;
    frame_words_nxt = frame_words_r;
    at_limit_nxt = at_limit_r;
    over_limit_nxt = over_limit_r;
    cfg_nxt = cfg_r;
    frame_id_nxt = frame_id_r;
    ihl_nxt = ihl_r;
    csum_nxt = csum_r;
    ip_total_nxt = ip_total_r;
    need_nxt = need_r;
    udp_len_nxt = udp_len_r;
    udp_err_nxt = udp_err_r;
    seq_lo_nxt = seq_lo_r;
    seq_mid_nxt = seq_mid_r;
    count_nxt = count_r;
    msg_idx_nxt = msg_idx_r;
    remaining_nxt = remaining_r;
    field_nxt = field_r;
    last_field_nxt = last_field_r;
    mtype_nxt = mtype_r;
    fmt_err_nxt = fmt_err_r;
    cnt_err_nxt = cnt_err_r;

    drop_now = 1'b0;
    drop_why = DROP_NONE;
    hdr_now = 1'b0;
    field_now = 1'b0;
    field_last = 1'b0;
    fmt_now = 1'b0;
    cnt_now = 1'b0;
    walk_end_now = 1'b0;
    vrd_now = 1'b0;
    vrd_why = VRD_GOOD;

    if (i_valid) begin
      // Frame length and bytes still owed to the IP total length
      if (first) begin
        words_nxt = {{(WORDS_W - 1) {1'b0}}, 1'b1};
      end else if (words_r != WORDS_W'(RUNT_WORDS)) begin
        words_nxt = words_r + 1'b1;
      end
      need_nxt = (need_r > LEN_W'(KEEP_W)) ? need_r - LEN_W'(KEEP_W) : '0;
      if (first) begin
        frame_words_nxt = {{(FRAME_WORDS_W - 1) {1'b0}}, 1'b1};
      end else if (frame_words_r != '1) begin
        frame_words_nxt = frame_words_r + 1'b1;
      end

      case (phase_r)
        PH_ETH: begin
          if (first) begin
            cfg_nxt = i_cfg;
            fmt_err_nxt = 1'b0;
            cnt_err_nxt = 1'b0;
            if (!i_init_done) begin
              drop_now = 1'b1;
              drop_why = DROP_INIT;
            end else if (!i_cfg.enable) begin
              drop_now = 1'b1;
              drop_why = DROP_DISABLED;
            end else if (!i_data[0]) begin
              drop_now = 1'b1;
              drop_why = DROP_NOT_MCAST;
            end else begin
              cnt_nxt = cnt_r + 1'b1;
            end
          end else if (cnt_r != ETH_TYPE_WORD) begin
            cnt_nxt = cnt_r + 1'b1;
          end else if (lane_ok[1]) begin
            if (tag_word) begin
              if (!tagged_allowed) begin
                drop_now = 1'b1;
                drop_why = DROP_VLAN;
              end else if (lane_ok[3] && (vid != cfg_r.vlan_id)) begin
                drop_now = 1'b1;
                drop_why = DROP_VLAN;
              end else begin
                tagged_nxt = 1'b1;
              end
            end else if (!tagged_r && !untagged_allowed) begin
              drop_now = 1'b1;
              drop_why = DROP_VLAN;
            end else if (type_or_tpid != ETHERTYPE_IPV4) begin
              drop_now = 1'b1;
              drop_why = DROP_ETHERTYPE;
            end else if (lane_ok[2] && ((i_data[23:20] != IP_VERSION) || (i_data[19:16] < MIN_IHL))) begin
              drop_now = 1'b1;
              drop_why = DROP_IP_VERSION;
            end else begin
              ihl_nxt   = i_data[19:16];
              csum_nxt  = CSUM_W'(hi_half);
              phase_nxt = PH_IP;
              cnt_nxt   = IP_LEN_WORD;
            end
          end
        end

        PH_IP: begin
          if (cnt_r == IP_LEN_WORD) begin
            ip_total_nxt = {i_data[7:0], i_data[15:8]};
            need_nxt = (ip_total_nxt > LEN_SKEW) ? ip_total_nxt - LEN_SKEW : '0;
          end

          if (cnt_r == ihl_r) begin
            csum_nxt = csum_sum;
          end else begin
            csum_nxt = csum_sum + CSUM_W'(hi_half);
          end

          if ((cnt_r == IP_FRAG_WORD) && lane_ok[1] &&
              (i_data[5] || ({i_data[4:0], i_data[15:8]} != 13'd0))) begin
            drop_now = 1'b1;
            drop_why = DROP_IP_FRAG;
          end else if ((cnt_r == IP_FRAG_WORD) && lane_ok[3] && (i_data[31:24] != IP_PROTO_UDP)) begin
            drop_now = 1'b1;
            drop_why = DROP_IP_PROTO;
          end else if ((cnt_r == IP_GROUP_WORD) && lane_ok[1] && !group_hit) begin
            drop_now = 1'b1;
            drop_why = DROP_GROUP;
          end else if ((cnt_r == ihl_r) && lane_ok[1] && !csum_good) begin
            drop_now = 1'b1;
            drop_why = DROP_IP_CSUM;
          end else if (cnt_r == ihl_r) begin
            phase_nxt = PH_UDP;
            cnt_nxt   = UDP_PORT_WORD;
          end else begin
            cnt_nxt = cnt_r + 1'b1;
          end
        end

        PH_UDP: begin
          cnt_nxt = cnt_r + 1'b1;
          case (cnt_r)
            UDP_PORT_WORD: begin
              udp_len_nxt = {i_data[23:16], i_data[31:24]};
              if (lane_ok[1] && ({i_data[7:0], i_data[15:8]} != cfg_r.udp_port)) begin
                drop_now = 1'b1;
                drop_why = DROP_UDP_PORT;
              end
            end
            UDP_SEQ_LO_WORD: begin
              seq_lo_nxt = hi_half;
              udp_err_nxt = (udp_len_r < MIN_UDP_LEN) || ({1'b0, udp_len_r} != udp_expect);
              remaining_nxt = (udp_len_r < MIN_UDP_LEN) ? '0 : udp_len_r - MIN_UDP_LEN;
            end
            UDP_SEQ_MID_WORD: begin
              seq_mid_nxt = i_data;
            end
            UDP_COUNT_WORD: begin
              // A frame ending here has no room for its FCS after the count
              if (!i_last) begin
                hdr_now = 1'b1;
                hdr_done_nxt = 1'b1;
                frame_id_nxt = frame_id_r + 1'b1;
                count_nxt = hi_half;
                msg_idx_nxt = '0;
              end
            end
            UDP_LAST_WORD: begin
              phase_nxt = PH_MSG;
              field_nxt = FLD_HDR;
            end
            default: ;
          endcase
        end

        PH_MSG: begin
          field_last = (field_r == last_field_r);
          if (field_r == FLD_HDR) begin
            if (msg_idx_r == count_r) begin
              walk_end_now = 1'b1;
              cnt_now = (remaining_r != '0);
            end else if (remaining_r == '0) begin
              cnt_now = 1'b1;
            end else if ((type_len == '0) || (slot_len != type_len) || (remaining_r < type_len)) begin
              fmt_now = 1'b1;
            end else begin
              field_now = !i_last;
              field_last = 1'b0;
              mtype_nxt = slot_type;
              last_field_nxt = field_t'((type_len >> 2) - 1'b1);
              remaining_nxt = remaining_r - type_len;
              field_nxt = field_r + 1'b1;
            end
          end else begin
            field_now = !i_last;
            if (field_last) begin
              field_nxt   = FLD_HDR;
              msg_idx_nxt = msg_idx_r + 1'b1;
            end else begin
              field_nxt = field_r + 1'b1;
            end
          end

          fmt_err_nxt = fmt_err_r || fmt_now;
          cnt_err_nxt = cnt_err_r || cnt_now;
          if (walk_end_now || fmt_now || cnt_now) begin
            phase_nxt = PH_TAIL;
          end
        end

        PH_TAIL, PH_DROP: ;
        default: ;
      endcase

      if (drop_now) begin
        phase_nxt = PH_DROP;
      end

      // Frame end: a verdict for a frame with a header, else a short-header drop
      if (i_last) begin
        if (hdr_done_r) begin
          vrd_now = 1'b1;
          if (i_err) begin
            vrd_why = VRD_MAC_ERR;
          end else if (!crc_good) begin
            vrd_why = VRD_FCS;
          end else if (too_long) begin
            vrd_why = VRD_LONG;
          end else if (runt) begin
            vrd_why = VRD_RUNT;
          end else if (trunc) begin
            vrd_why = VRD_TRUNC;
          end else if (udp_err_r) begin
            vrd_why = VRD_UDP_LEN;
          end else if (fmt_err_nxt) begin
            vrd_why = VRD_MSG_FORMAT;
          end else if (cnt_err_nxt || (phase_nxt != PH_TAIL)) begin
            vrd_why = VRD_MSG_COUNT;
          end
        end else if ((phase_r != PH_DROP) && !drop_now) begin
          drop_now = 1'b1;
          drop_why = DROP_RUNT_HDR;
        end

        phase_nxt = PH_ETH;
        cnt_nxt = '0;
        tagged_nxt = 1'b0;
        hdr_done_nxt = 1'b0;
      end
    end

    // Limit flags for the next word, judged with the tag as it now stands
    if (i_valid) begin
      at_limit_nxt   = (frame_words_nxt == limit_words);
      over_limit_nxt = (frame_words_nxt > limit_words);
    end
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= PH_ETH;
      cnt_r <= '0;
      tagged_r <= 1'b0;
      hdr_done_r <= 1'b0;
      words_r <= '0;
      frame_words_r <= '0;
      at_limit_r <= 1'b0;
      over_limit_r <= 1'b0;
      // The first header after reset carries frame ID 0
      frame_id_r <= '1;
      ihl_r <= '0;
      need_r <= '0;
      udp_err_r <= 1'b0;
      count_r <= '0;
      msg_idx_r <= '0;
      remaining_r <= '0;
      field_r <= FLD_HDR;
      last_field_r <= FLD_HDR;
      fmt_err_r <= 1'b0;
      cnt_err_r <= 1'b0;
    end else begin
      phase_r <= phase_nxt;
      cnt_r <= cnt_nxt;
      tagged_r <= tagged_nxt;
      hdr_done_r <= hdr_done_nxt;
      words_r <= words_nxt;
      frame_words_r <= frame_words_nxt;
      at_limit_r <= at_limit_nxt;
      over_limit_r <= over_limit_nxt;
      frame_id_r <= frame_id_nxt;
      ihl_r <= ihl_nxt;
      need_r <= need_nxt;
      udp_err_r <= udp_err_nxt;
      count_r <= count_nxt;
      msg_idx_r <= msg_idx_nxt;
      remaining_r <= remaining_nxt;
      field_r <= field_nxt;
      last_field_r <= last_field_nxt;
      fmt_err_r <= fmt_err_nxt;
      cnt_err_r <= cnt_err_nxt;
    end
  end

  // Header data, meaningful only in the phase that reads it
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      prev_hi_r <= hi_half;
    end
    cfg_r <= cfg_nxt;
    csum_r <= csum_nxt;
    ip_total_r <= ip_total_nxt;
    udp_len_r <= udp_len_nxt;
    seq_lo_r <= seq_lo_nxt;
    seq_mid_r <= seq_mid_nxt;
    mtype_r <= mtype_nxt;
  end

  // Output pulses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_hdr_valid   <= 1'b0;
      o_field_valid <= 1'b0;
      o_vrd_valid   <= 1'b0;
      o_drop_valid  <= 1'b0;
      o_frame_done  <= 1'b0;
      o_frame_bad   <= 1'b0;
      o_frame_long  <= 1'b0;
    end else begin
      o_hdr_valid   <= hdr_now;
      o_field_valid <= field_now;
      o_vrd_valid   <= vrd_now;
      o_drop_valid  <= drop_now;
      o_frame_done  <= i_valid && i_last;
      o_frame_bad   <= vrd_now && (vrd_why != VRD_GOOD);
      o_frame_long  <= vrd_now && (vrd_why == VRD_LONG);
    end
  end

  // Output records, held between pulses
  always_ff @(posedge i_clk) begin
    if (hdr_now) begin
      o_hdr.frame_id <= frame_id_nxt;
      o_hdr.seq <= {lo_half, seq_mid_r, seq_lo_r};
      o_hdr.count <= hi_half;
    end
    if (field_now) begin
      o_field.frame_id <= frame_id_r;
      o_field.msg_idx <= msg_idx_r;
      o_field.mtype <= (field_r == FLD_HDR) ? slot_type : mtype_r;
      o_field.field <= field_r;
      o_field.last <= field_last;
      o_field.data <= {lo_half, prev_hi_r};
    end
    if (vrd_now) begin
      o_vrd.frame_id <= frame_id_r;
      o_vrd.verdict  <= vrd_why;
    end
    if (drop_now) begin
      o_drop_reason <= drop_why;
    end
  end

  // Checks
`ifndef SYNTHESIS
  logic hdr_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_open_r <= 1'b0;
    end else if (o_hdr_valid) begin
      hdr_open_r <= 1'b1;
    end else if (o_vrd_valid) begin
      hdr_open_r <= 1'b0;
    end
  end

  a_keep_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && i_last |-> i_keep inside {4'b0001, 4'b0011, 4'b0111, 4'b1111});

  a_hdr_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_hdr_valid |-> !hdr_open_r && !o_field_valid && !o_vrd_valid && !o_drop_valid);

  a_field_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_field_valid |-> hdr_open_r && !o_vrd_valid &&
                   (o_field.frame_id == o_hdr.frame_id) && (o_field.msg_idx < o_hdr.count));

  a_vrd_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_vrd_valid |-> hdr_open_r && o_frame_done && !o_drop_valid &&
                   (o_vrd.frame_id == o_hdr.frame_id));

  a_bad_is_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_frame_bad == (o_vrd_valid && (o_vrd.verdict != VRD_GOOD)));

  a_long_is_bad :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_frame_long == (o_frame_bad && (o_vrd.verdict == VRD_LONG)));

  a_drop_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_drop_valid |-> (o_drop_reason != DROP_NONE));

  a_walk_in_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (phase_r == PH_MSG) || (phase_r == PH_TAIL) |-> hdr_done_r);
`endif

endmodule

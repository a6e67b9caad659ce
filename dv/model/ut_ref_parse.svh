// Line parser: header checks, message split and frame verdict

parameter int unsigned PARSE_LAT = 1;
parameter int unsigned VERDICT_LAT = 1;
parameter int unsigned ETH_MAX_BYTES = 1518;
parameter int unsigned VLAN_TAG_BYTES = 4;

class ut_ref_parsed;
  drop_e drop;
  cycle_t start_cycle;
  ut_ref_pev event_q[$];
endclass

class ut_ref_parser;

  static function logic [31:0] crc32(const ref byte unsigned data[$], input int unsigned length);
    logic [31:0] crc = 32'hffff_ffff;
    for (int unsigned i = 0; i < length; i++) begin
      crc = crc ^ 32'(data[i]);
      for (int bit_index = 0; bit_index < 8; bit_index++)
        crc = crc[0] ? ((crc >> 1) ^ 32'hedb8_8320) : (crc >> 1);
    end
    return ~crc;
  endfunction

  static function int unsigned get16_be(const ref byte unsigned data[$], input int unsigned at);
    return (int'(data[at]) << 8) | int'(data[at+1]);
  endfunction

  static function logic [31:0] get32_le(const ref byte unsigned data[$], input int unsigned at);
    logic [31:0] value = '0;
    for (int i = 0; i < 4; i++) if (at + i < data.size()) value[8*i+:8] = data[at+i];
    return value;
  endfunction

  static function int unsigned msg_bytes(logic [7:0] mtype);
    case (mtype)
      MSG_BBO: return BBO_BYTES;
      MSG_TRADE: return TRADE_BYTES;
      MSG_STATUS: return STATUS_BYTES;
      MSG_HEARTBEAT: return HEARTBEAT_BYTES;
      default: return 0;
    endcase
  endfunction

  // Header checks in the order the parser makes them. A check needs every
  // byte it reads, FCS included, so a frame that ends first is a header runt.
  static function drop_e check_headers(ut_ref_frame frame, line_cfg_t cfg, output int unsigned ip_at,
                                       output int unsigned udp_at, output int unsigned payload_at);
    int unsigned size = frame.data.size();
    int unsigned ethertype;
    int unsigned ihl;
    int unsigned sum;
    int unsigned count_word;
    bit has_tag;
    logic [31:0] group;
    bit group_hit;

    ip_at = ETH_HDR_BYTES;
    udp_at = 0;
    payload_at = 0;
    if (!cfg.enable) return DROP_DISABLED;
    if (!frame.data[0][0]) return DROP_NOT_MCAST;

    // Tag and EtherType
    if (size < 14) return DROP_RUNT_HDR;
    has_tag = get16_be(frame.data, 12) == 32'(ETHERTYPE_VLAN);
    if (has_tag && !(cfg.vlan_mode inside {VLAN_REQUIRED, VLAN_OPTIONAL})) return DROP_VLAN;
    if (!has_tag && cfg.vlan_mode == VLAN_REQUIRED) return DROP_VLAN;
    if (has_tag) begin
      if (size < 16) return DROP_RUNT_HDR;
      if ((get16_be(frame.data, 14) & 32'hfff) != 32'(cfg.vlan_id)) return DROP_VLAN;
      ip_at = ETH_HDR_BYTES + VLAN_TAG_BYTES;
    end
    if (size < ip_at) return DROP_RUNT_HDR;
    ethertype = get16_be(frame.data, ip_at - 2);
    if (ethertype != 32'(ETHERTYPE_IPV4)) return DROP_ETHERTYPE;

    // IPv4
    if (size < ip_at + 1) return DROP_RUNT_HDR;
    ihl = frame.data[ip_at] & 8'h0f;
    if ((frame.data[ip_at] >> 4) != 4 || ihl < 5) return DROP_IP_VERSION;
    if (size < ip_at + 8) return DROP_RUNT_HDR;
    if ((get16_be(frame.data, ip_at + 6) & 32'h3fff) != 0) return DROP_IP_FRAG;
    if (size < ip_at + 10) return DROP_RUNT_HDR;
    if (frame.data[ip_at+9] != IP_PROTO_UDP) return DROP_IP_PROTO;
    if (size < ip_at + 20) return DROP_RUNT_HDR;
    group = {frame.data[ip_at+16], frame.data[ip_at+17], frame.data[ip_at+18], frame.data[ip_at+19]};
    group_hit = 1'b0;
    for (int g = 0; g < NUM_GROUPS; g++)
      if (cfg.group_valid[g] && cfg.group_addr[g] == group) group_hit = 1'b1;
    if (!group_hit) return DROP_GROUP;
    if (size < ip_at + 4 * ihl) return DROP_RUNT_HDR;
    sum = 0;
    for (int unsigned i = 0; i < 2 * ihl; i++) sum += get16_be(frame.data, ip_at + 2 * i);
    while (sum >> 16 != 0) sum = (sum & 32'hffff) + (sum >> 16);
    if (sum != 32'hffff) return DROP_IP_CSUM;

    // UDP and the packet header's count field
    udp_at = ip_at + 4 * ihl;
    if (size < udp_at + 4) return DROP_RUNT_HDR;
    if (get16_be(frame.data, udp_at + 2) != 32'(cfg.udp_port)) return DROP_UDP_PORT;
    payload_at = udp_at + UDP_HDR_BYTES;
    count_word = (payload_at + 9) / 4;
    if (frame.word_cycle.size() <= count_word + 1) return DROP_RUNT_HDR;
    return DROP_NONE;
  endfunction

  static function cycle_t byte_cycle(ut_ref_frame frame, int unsigned at);
    return frame.word_cycle[at/4];
  endfunction

  // Longest frame with its FCS, four bytes more with a VLAN tag
  static function int unsigned max_frame_bytes(ut_ref_frame frame);
    bit has_tag = frame.data.size() >= 14 && get16_be(frame.data, 12) == 32'h8100;
    return has_tag ? ETH_MAX_BYTES + VLAN_TAG_BYTES : ETH_MAX_BYTES;
  endfunction

  // Parser events for one frame, or the reason it was dropped
  static function ut_ref_parsed parse(ut_ref_frame frame, line_cfg_t cfg);
    ut_ref_parsed result = new();
    ut_ref_pev header;
    ut_ref_pev verdict;
    int unsigned ip_at;
    int unsigned udp_at;
    int unsigned payload_at;
    int unsigned size = frame.data.size();
    int unsigned last_word = frame.word_cycle.size() - 1;
    int unsigned ip_total;
    int unsigned udp_len;
    int unsigned payload_end;
    int unsigned at;
    int unsigned count;
    int unsigned walked;
    bit format_error;
    bit count_error;
    verdict_e outcome;

    result.start_cycle = frame.word_cycle[0];
    result.drop = check_headers(frame, cfg, ip_at, udp_at, payload_at);
    if (result.drop != DROP_NONE) return result;

    header = new();
    header.kind = PEV_HDR;
    header.seq = {get32_le(frame.data, payload_at + 4), get32_le(frame.data, payload_at)};
    count = get32_le(frame.data, payload_at + 8) & 32'hffff;
    header.count = count;
    header.cycle = byte_cycle(frame, payload_at + 9) + PARSE_LAT;
    result.event_q.push_back(header);

    // Message walk over the UDP payload
    ip_total = get16_be(frame.data, ip_at + 2);
    udp_len = get16_be(frame.data, udp_at + 4);
    payload_end = udp_at + udp_len;
    at = payload_at + PKT_HDR_BYTES;
    walked = 0;
    format_error = 1'b0;
    count_error = 1'b0;
    if (udp_len >= 24) begin
      forever begin
        logic [31:0] first;
        int unsigned length;
        if (walked == count) begin
          count_error = at < payload_end;
          break;
        end
        if (at >= payload_end) begin
          count_error = 1'b1;
          break;
        end
        first = get32_le(frame.data, at);
        length = msg_bytes(first[7:0]);
        if (length == 0 || first[31:16] != length || at + length > payload_end) begin
          format_error = 1'b1;
          break;
        end
        for (int unsigned word = 0; word < length / 4; word++) begin
          ut_ref_pev field;
          int unsigned last_byte = at + 4 * word + 3;
          if (last_byte / 4 >= last_word) break;
          field = new();
          field.kind = PEV_WORD;
          field.msg_idx = walked;
          field.mtype = msg_type_e'(first[7:0]);
          field.field = word;
          field.last = word == length / 4 - 1;
          field.data = get32_le(frame.data, at + 4 * word);
          field.cycle = byte_cycle(frame, last_byte) + PARSE_LAT;
          result.event_q.push_back(field);
        end
        at += length;
        walked++;
      end
    end

    // Verdict, first rule that applies
    if (frame.mac_err) outcome = VRD_MAC_ERR;
    else if (size < FCS_BYTES || crc32(frame.data, size - FCS_BYTES) != get32_le(frame.data, size - FCS_BYTES))
      outcome = VRD_FCS;
    else if (size > max_frame_bytes(frame)) outcome = VRD_LONG;
    else if (size < MIN_FRAME_BYTES) outcome = VRD_RUNT;
    else if (size - FCS_BYTES < ip_at + ip_total) outcome = VRD_TRUNC;
    else if (udp_len != ip_total - (udp_at - ip_at) || udp_len < 24) outcome = VRD_UDP_LEN;
    else if (format_error) outcome = VRD_MSG_FORMAT;
    else if (count_error) outcome = VRD_MSG_COUNT;
    else outcome = VRD_GOOD;

    verdict = new();
    verdict.kind = PEV_VERDICT;
    verdict.verdict = outcome;
    verdict.cycle = frame.word_cycle[last_word] + VERDICT_LAT;
    result.event_q.push_back(verdict);
    return result;
  endfunction

endclass

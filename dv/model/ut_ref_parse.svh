// Line parser: header checks, message split and frame verdict

parameter int unsigned PARSE_LAT = 1;
parameter int unsigned VERDICT_LAT = 1;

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

  // Header checks in the order of the drop reasons
  static function drop_e check_headers(ut_ref_frame frame, line_cfg_t cfg, output int unsigned ip_at,
                                       output int unsigned udp_at, output int unsigned payload_at);
    int unsigned at;
    int unsigned ethertype;
    int unsigned ihl;
    int unsigned sum;
    int unsigned size = frame.data.size();
    bit has_tag;
    logic [31:0] group;
    bit group_hit;

    ip_at = 0;
    udp_at = 0;
    payload_at = 0;
    if (!cfg.enable) return DROP_DISABLED;
    if (size < ETH_HDR_BYTES) return DROP_RUNT_HDR;
    if (!frame.data[0][0]) return DROP_NOT_MCAST;

    ethertype = get16_be(frame.data, 12);
    has_tag = ethertype == ETHERTYPE_VLAN;
    at = ETH_HDR_BYTES;
    if (has_tag) begin
      if (size < ETH_HDR_BYTES + VLAN_TAG_BYTES) return DROP_RUNT_HDR;
      if (cfg.vlan_mode == VLAN_NONE) return DROP_VLAN;
      if ((get16_be(frame.data, 14) & 12'hfff) != cfg.vlan_id) return DROP_VLAN;
      ethertype = get16_be(frame.data, 16);
      at += VLAN_TAG_BYTES;
    end else if (cfg.vlan_mode == VLAN_REQUIRED) begin
      return DROP_VLAN;
    end
    if (ethertype != ETHERTYPE_IPV4) return DROP_ETHERTYPE;

    ip_at = at;
    if (size < ip_at + IPV4_MIN_HDR_BYTES) return DROP_RUNT_HDR;
    ihl = frame.data[ip_at] & 8'h0f;
    if ((frame.data[ip_at] >> 4) != 4 || ihl < 5) return DROP_IP_VERSION;
    if (size < ip_at + 4 * ihl + UDP_HDR_BYTES) return DROP_RUNT_HDR;
    sum = 0;
    for (int unsigned i = 0; i < 2 * ihl; i++) sum += get16_be(frame.data, ip_at + 2 * i);
    while (sum >> 16 != 0) sum = (sum & 16'hffff) + (sum >> 16);
    if (sum != 16'hffff) return DROP_IP_CSUM;
    if ((get16_be(frame.data, ip_at + 6) & 16'h3fff) != 0) return DROP_IP_FRAG;
    if (frame.data[ip_at+9] != IP_PROTO_UDP) return DROP_IP_PROTO;

    udp_at = ip_at + 4 * ihl;
    if (get16_be(frame.data, udp_at + 2) != cfg.udp_port) return DROP_UDP_PORT;
    group = {frame.data[ip_at+16], frame.data[ip_at+17], frame.data[ip_at+18], frame.data[ip_at+19]};
    group_hit = 1'b0;
    for (int g = 0; g < NUM_GROUPS; g++)
      if (cfg.group_valid[g] && cfg.group_addr[g] == group) group_hit = 1'b1;
    if (!group_hit) return DROP_GROUP;
    payload_at = udp_at + UDP_HDR_BYTES;
    if (size < payload_at + PKT_HDR_BYTES) return DROP_RUNT_HDR;
    return DROP_NONE;
  endfunction

  static function cycle_t byte_cycle(ut_ref_frame frame, int unsigned at);
    int unsigned word = at / 4;
    if (word >= frame.word_cycle.size()) word = frame.word_cycle.size() - 1;
    return frame.word_cycle[word];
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
    int unsigned body_end;
    int unsigned at;
    int unsigned count;
    int unsigned found;
    verdict_e outcome;

    result.start_cycle = frame.word_cycle.size() > 0 ? frame.word_cycle[0] : 0;
    result.drop = check_headers(frame, cfg, ip_at, udp_at, payload_at);
    if (result.drop != DROP_NONE) return result;

    // Packet header
    header = new();
    header.kind = PEV_HDR;
    header.seq = {get32_le(frame.data, payload_at + 4), get32_le(frame.data, payload_at)};
    count = get32_le(frame.data, payload_at + 8) & 16'hffff;
    header.count = count;
    header.cycle = byte_cycle(frame, payload_at + 9) + PARSE_LAT;
    result.event_q.push_back(header);

    // Frame verdict, worst reason first
    body_end = size >= FCS_BYTES ? size - FCS_BYTES : 0;
    outcome = VRD_GOOD;
    if (get16_be(frame.data, udp_at + 4) != get16_be(frame.data, ip_at + 2) - (udp_at - ip_at))
      outcome = VRD_UDP_LEN;
    if (ip_at + get16_be(frame.data, ip_at + 2) > body_end) outcome = VRD_TRUNC;
    else if (ip_at + get16_be(frame.data, ip_at + 2) < body_end && size > MIN_FRAME_BYTES)
      outcome = VRD_UDP_LEN;

    // Messages, each word on its own
    at = payload_at + PKT_HDR_BYTES;
    found = 0;
    while (at + 4 <= body_end && at + 4 <= ip_at + get16_be(frame.data, ip_at + 2)) begin
      logic [31:0] first = get32_le(frame.data, at);
      int unsigned length = msg_bytes(first[7:0]);
      if (length == 0 || first[31:16] != length) begin
        if (outcome == VRD_GOOD) outcome = VRD_MSG_FORMAT;
        break;
      end
      if (at + length > body_end) break;
      for (int unsigned word = 0; word < length / 4; word++) begin
        ut_ref_pev field = new();
        field.kind = PEV_WORD;
        field.msg_idx = found;
        field.mtype = msg_type_e'(first[7:0]);
        field.field = word;
        field.last = word == length / 4 - 1;
        field.data = get32_le(frame.data, at + 4 * word);
        field.cycle = byte_cycle(frame, at + 4 * word + 3) + PARSE_LAT;
        result.event_q.push_back(field);
      end
      at += length;
      found++;
    end
    if (outcome == VRD_GOOD && found != count) outcome = VRD_MSG_COUNT;
    if (size < MIN_FRAME_BYTES) outcome = VRD_RUNT;
    if (crc32(frame.data, body_end) != get32_le(frame.data, body_end)) outcome = VRD_FCS;
    if (frame.mac_err) outcome = VRD_MAC_ERR;

    verdict = new();
    verdict.kind = PEV_VERDICT;
    verdict.verdict = outcome;
    verdict.cycle = frame.word_cycle[frame.word_cycle.size()-1] + VERDICT_LAT;
    result.event_q.push_back(verdict);
    return result;
  endfunction

endclass

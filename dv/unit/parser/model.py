"""Reference model of the line parser, written from the feed protocol rules."""

import struct
import zlib
from dataclasses import dataclass, field

# Header drop reasons
DROP_NOT_MCAST = 1
DROP_VLAN = 2
DROP_ETHERTYPE = 3
DROP_IP_VERSION = 4
DROP_IP_CSUM = 5
DROP_IP_FRAG = 6
DROP_IP_PROTO = 7
DROP_UDP_PORT = 8
DROP_GROUP = 9
DROP_DISABLED = 10
DROP_INIT = 11
DROP_RUNT_HDR = 12

# Frame verdicts
VRD_GOOD = 0
VRD_FCS = 1
VRD_MAC_ERR = 2
VRD_RUNT = 3
VRD_TRUNC = 4
VRD_UDP_LEN = 5
VRD_MSG_COUNT = 6
VRD_MSG_FORMAT = 7
VRD_LONG = 9

# Longest frame, FCS included
MAX_FRAME = 1518
MAX_FRAME_TAGGED = 1522

VLAN_NONE = 0
VLAN_REQUIRED = 1
VLAN_OPTIONAL = 2

MSG_BYTES = {1: 32, 2: 24, 3: 16, 4: 8}

DROP_NAMES = {
    1: "NOT_MCAST", 2: "VLAN", 3: "ETHERTYPE", 4: "IP_VERSION", 5: "IP_CSUM",
    6: "IP_FRAG", 7: "IP_PROTO", 8: "UDP_PORT", 9: "GROUP", 10: "DISABLED",
    11: "INIT", 12: "RUNT_HDR"}
VRD_NAMES = {
    0: "GOOD", 1: "FCS", 2: "MAC_ERR", 3: "RUNT", 4: "TRUNC", 5: "UDP_LEN",
    6: "MSG_COUNT", 7: "MSG_FORMAT", 9: "LONG"}


@dataclass
class LineCfg:
    enable: bool = True
    vlan_mode: int = VLAN_OPTIONAL
    vlan_id: int = 0
    udp_port: int = 0
    groups: list = field(default_factory=list)  # (valid, address) per entry

    def group_hit(self, addr):
        return any(valid and a == addr for valid, a in self.groups)


@dataclass
class Outcome:
    """What one frame produces, each event at the byte whose port word decides it."""
    drop: tuple = None      # (reason, byte)
    header: tuple = None    # (seq, count, byte)
    fields: list = field(default_factory=list)  # (msg_idx, mtype, field, last, data, byte)
    verdict: int = None


class Short(Exception):
    """The frame ended before the bytes a rule needs."""


def ones_sum(data):
    total = 0
    for i in range(0, len(data), 2):
        total += (data[i] << 8) | data[i + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def parse(data, complete, err, cfg, init_done):
    """Model one frame. data holds the bytes received, FCS included when complete."""
    out = Outcome()
    size = len(data)

    def need(last_byte):
        if last_byte >= size:
            raise Short()

    def be16(at):
        need(at + 1)
        return (data[at] << 8) | data[at + 1]

    # Header checks in rule order
    try:
        if not init_done:
            out.drop = (DROP_INIT, 0)
            return out
        if not cfg.enable:
            out.drop = (DROP_DISABLED, 0)
            return out
        if not data[0] & 1:
            out.drop = (DROP_NOT_MCAST, 0)
            return out
        tagged = be16(12) == 0x8100
        if tagged:
            if cfg.vlan_mode not in (VLAN_REQUIRED, VLAN_OPTIONAL):
                out.drop = (DROP_VLAN, 13)
                return out
            if be16(14) & 0xFFF != cfg.vlan_id:
                out.drop = (DROP_VLAN, 15)
                return out
        elif cfg.vlan_mode == VLAN_REQUIRED:
            out.drop = (DROP_VLAN, 13)
            return out
        ip = 18 if tagged else 14
        if be16(ip - 2) != 0x0800:
            out.drop = (DROP_ETHERTYPE, ip - 1)
            return out
        need(ip)
        version, ihl = data[ip] >> 4, data[ip] & 0xF
        if version != 4 or ihl < 5:
            out.drop = (DROP_IP_VERSION, ip)
            return out
        flags_frag = be16(ip + 6)
        if flags_frag & 0x2000 or flags_frag & 0x1FFF:
            out.drop = (DROP_IP_FRAG, ip + 7)
            return out
        need(ip + 9)
        if data[ip + 9] != 17:
            out.drop = (DROP_IP_PROTO, ip + 9)
            return out
        need(ip + 19)
        if not cfg.group_hit(struct.unpack(">I", data[ip + 16:ip + 20])[0]):
            out.drop = (DROP_GROUP, ip + 19)
            return out
        hdr_len = ihl * 4
        need(ip + hdr_len - 1)
        if ones_sum(data[ip:ip + hdr_len]) != 0xFFFF:
            out.drop = (DROP_IP_CSUM, ip + hdr_len - 1)
            return out
        udp = ip + hdr_len
        if be16(udp + 2) != cfg.udp_port:
            out.drop = (DROP_UDP_PORT, udp + 3)
            return out
        # The count must be followed by at least one more byte of the frame
        count_end = udp + 8 + 9
        need(count_end + 1 if complete else count_end)
    except Short:
        if complete:
            out.drop = (DROP_RUNT_HDR, size - 1)
        return out

    ip_total = struct.unpack(">H", data[ip + 2:ip + 4])[0]
    udp_len = struct.unpack(">H", data[udp + 4:udp + 6])[0]
    seq = struct.unpack("<Q", data[udp + 8:udp + 16])[0]
    count = struct.unpack("<H", data[udp + 16:udp + 18])[0]
    out.header = (seq, count, count_end)

    # A field is seen if its last byte lands on a word before the frame's last
    last_word = (size - 1) // 4

    def seen(byte):
        return byte < size and (not complete or byte // 4 < last_word)

    # Message walk over the UDP payload as the UDP length gives it
    walk = None
    if udp_len >= 24:
        end = udp + udp_len
        pos = udp + 24
        n = 0
        while walk is None:
            if n == count:
                walk = VRD_MSG_COUNT if pos != end else VRD_GOOD
            elif pos == end:
                walk = VRD_MSG_COUNT
            elif pos + 3 >= size:
                walk = "pending"
            else:
                mtype = data[pos]
                mlen = struct.unpack("<H", data[pos + 2:pos + 4])[0]
                expected = MSG_BYTES.get(mtype)
                if expected is None or mlen != expected or pos + expected > end:
                    walk = VRD_MSG_FORMAT
                else:
                    words = expected // 4
                    for k in range(words):
                        last = pos + 4 * k + 3
                        if seen(last):
                            value = struct.unpack("<I", data[last - 3:last + 1])[0]
                            out.fields.append((n, mtype, k, k == words - 1, value, last))
                    pos += expected
                    n += 1

    if not complete:
        return out

    # Verdict in rule order
    fcs_ok = size >= 4 and zlib.crc32(data[:-4]) == struct.unpack("<I", data[-4:])[0]
    if err:
        out.verdict = VRD_MAC_ERR
    elif not fcs_ok:
        out.verdict = VRD_FCS
    elif size > (MAX_FRAME_TAGGED if tagged else MAX_FRAME):
        out.verdict = VRD_LONG
    elif size < 64:
        out.verdict = VRD_RUNT
    elif size - 4 < ip + ip_total:
        out.verdict = VRD_TRUNC
    elif udp_len != ip_total - hdr_len or udp_len < 24:
        out.verdict = VRD_UDP_LEN
    elif walk == "pending" or walk is None:
        raise AssertionError("message walk unfinished in a whole, consistent frame")
    else:
        out.verdict = walk
    return out


@dataclass
class Row:
    """One port cycle of stimulus."""
    rst_n: int = 1
    valid: int = 0
    data: int = 0
    keep: int = 0
    last: int = 0
    err: int = 0
    init_done: int = 1
    cfg: int = 0


def expected_events(rows, cfgs):
    """Run the port stream through the model. Each event is (kind, cycle, values...)."""
    events = []
    frame_id = 0
    words = []

    def finish(complete, err):
        nonlocal frame_id
        first = rows[words[0]]
        data = bytearray()
        for i, c in enumerate(words):
            row = rows[c]
            nbytes = 4
            if complete and i == len(words) - 1:
                nbytes = {1: 1, 3: 2, 7: 3, 15: 4}[row.keep]
            data += row.data.to_bytes(4, "little")[:nbytes]
        out = parse(bytes(data), complete, err, cfgs[first.cfg], first.init_done)

        def at(byte):
            return words[byte // 4] + 1

        if out.drop is not None:
            events.append(("D", at(out.drop[1]), out.drop[0]))
        if out.header is not None:
            seq, count, byte = out.header
            events.append(("H", at(byte), frame_id, seq, count))
            for idx, mtype, fld, last, value, byte in out.fields:
                events.append(("F", at(byte), frame_id, idx, mtype, fld, int(last), value,
                               words[byte // 4]))
            if complete:
                events.append(("V", words[-1] + 1, frame_id, out.verdict))
            frame_id = (frame_id + 1) % 256
        if complete:
            bad = out.header is not None and out.verdict != VRD_GOOD
            long = out.header is not None and out.verdict == VRD_LONG
            events.append(("E", words[-1] + 1, int(bad), int(long)))
        words.clear()

    for c, row in enumerate(rows):
        if not row.rst_n:
            if words:
                finish(False, 0)
            frame_id = 0
            continue
        if row.valid:
            words.append(c)
            if row.last:
                finish(True, row.err)
    if words:
        finish(False, 0)
    return events

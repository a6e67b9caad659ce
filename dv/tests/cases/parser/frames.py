"""Test frames for the line parser, built with scapy from fixed seeds."""

import random
import struct
import zlib

from scapy.layers.inet import IP, UDP, IPOption, IPOption_NOP
from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Raw

BBO, TRADE, STATUS, HEARTBEAT = 1, 2, 3, 4
MSG_BYTES = {BBO: 32, TRADE: 24, STATUS: 16, HEARTBEAT: 8}

# Line configurations. Group entry 6 holds an address but is not valid.
GROUPS = [0xEF010101, 0xEF010102, 0xEF0A0001, 0xE0000101,
          0xEFFF0010, 0xE8112233, 0xEF0100FF, 0x00000000]
GROUP_VALID = [1, 1, 1, 1, 1, 1, 0, 0]
OUTSIDE_GROUPS = [0xEF010103, 0xEF0100FF, 0xEF010001, 0xC0A80001, 0xE0000001]

CONFIGS = [
    # enable, vlan mode, VID, UDP port
    dict(enable=1, vlan_mode=2, vlan_id=100, udp_port=30001),
    dict(enable=1, vlan_mode=0, vlan_id=100, udp_port=30001),
    dict(enable=1, vlan_mode=1, vlan_id=0x7A5, udp_port=30001),
    dict(enable=0, vlan_mode=2, vlan_id=100, udp_port=30001),
    dict(enable=1, vlan_mode=3, vlan_id=100, udp_port=30001),
    dict(enable=1, vlan_mode=2, vlan_id=0, udp_port=0xC350),
]
for c in CONFIGS:
    c["groups"] = list(zip(GROUP_VALID, GROUPS))
# The last two lines filter on other tables, so a frame whose configuration
# changes under it shows whether the table was held from the frame start
CONFIGS[4]["groups"] = list(zip([1, 0, 1, 0, 1, 0, 1, 0], GROUPS))
CONFIGS[5]["groups"] = list(zip([0, 1, 0, 1, 0, 1, 1, 1], GROUPS[4:] + GROUPS[:4]))


def fcs(frame):
    return struct.pack("<I", zlib.crc32(frame))


def group_mac(group):
    return "01:00:5e:%02x:%02x:%02x" % ((group >> 16) & 0x7F, (group >> 8) & 0xFF, group & 0xFF)


def ip_text(addr):
    return ".".join(str((addr >> s) & 0xFF) for s in (24, 16, 8, 0))


class FrameMaker:
    """Builds feed frames and faults. Every frame comes with a short label."""

    def __init__(self, seed):
        self.rng = random.Random(seed)

    # Messages
    def message(self, mtype, length=None, flags=None):
        r = self.rng
        length = MSG_BYTES.get(mtype, 8) if length is None else length
        flags = r.randrange(256) if flags is None else flags
        head = struct.pack("<BBH", mtype, flags, length)
        inst = r.getrandbits(32)
        if mtype == BBO:
            body = struct.pack("<IIIiiQ", inst, r.getrandbits(32), r.getrandbits(32),
                               r.randint(-2**31, 2**31 - 1), r.randint(-2**31, 2**31 - 1),
                               r.getrandbits(64))
        elif mtype == TRADE:
            body = struct.pack("<IIiQ", inst, r.getrandbits(32),
                               r.randint(-2**31, 2**31 - 1), r.getrandbits(64))
        elif mtype == STATUS:
            body = struct.pack("<IB", inst, r.randrange(6)) + r.randbytes(7)
        else:
            body = r.randbytes(max(0, MSG_BYTES.get(mtype, 8) - 4))
        return head + body

    def messages(self, n):
        return [self.message(self.rng.choice([BBO, BBO, TRADE, STATUS, HEARTBEAT]))
                for _ in range(n)]

    def payload(self, msgs, count=None, seq=None):
        seq = self.rng.getrandbits(64) if seq is None else seq
        count = len(msgs) if count is None else count
        head = struct.pack("<QH", seq, count) + self.rng.randbytes(6)
        return head + b"".join(msgs)

    # Layers
    def frame(self, payload, cfg, tagged=None, vid=None, group=None, options=None,
              dport=None, udp_len=None, ip_kw=None, dst_mac=None, pad=True):
        r = self.rng
        if group is None:
            group = r.choice([g for v, g in cfg["groups"] if v])
        if tagged is None:
            tagged = cfg["vlan_mode"] in (1, 2) and (cfg["vlan_mode"] == 1 or r.random() < 0.5)
        if vid is None:
            vid = cfg["vlan_id"]
        if options is None:
            options = self.options() if r.random() < 0.3 else []
        fields = dict(src="10.1.%d.%d" % (r.randrange(256), r.randrange(1, 255)),
                      dst=ip_text(group), ttl=r.randrange(1, 256), id=r.randrange(65536),
                      tos=r.randrange(256), flags=r.choice([0, 2]), options=options)
        fields.update(ip_kw or {})
        dst = group_mac(group) if dst_mac is None else dst_mac
        src = "02:00:00:%02x:%02x:%02x" % (r.randrange(256), r.randrange(256), r.randrange(256))
        eth = Ether(dst=dst, src=src)
        if tagged:
            eth = eth / Dot1Q(vlan=vid, prio=r.randrange(8))
        ip = IP(**fields)
        udp = UDP(sport=r.randrange(1024, 65536),
                  dport=cfg["udp_port"] if dport is None else dport, chksum=0)
        if udp_len is not None:
            udp.len = udp_len
        body = bytes(eth / ip / udp / Raw(payload))
        if pad and len(body) < 60:
            body += bytes(60 - len(body))
        if pad and r.random() < 0.15:
            # Padding past the minimum, as some senders add
            body += r.randbytes(r.randint(1, 13))
        return body

    def options(self):
        r = self.rng
        words = r.randint(1, 10)
        choice = r.random()
        if choice < 0.4:
            return [IPOption_NOP()] * (4 * words)
        if choice < 0.7:
            # Router alert then padding to whole words
            return [IPOption(b"\x94\x04\x00\x00")] + [IPOption_NOP()] * (4 * (words - 1))
        # Raw bytes in an unknown option, one byte type and one byte length
        data = bytes([0x88, 4 * words]) + r.randbytes(4 * words - 2)
        return [IPOption(data)]

    # Whole frames, returned as (bytes with FCS, MAC error, label)
    def good(self, cfg, nmsg=None, **kw):
        nmsg = self.rng.choice([0, 1, 1, 2, 3, 5, 8, 20]) if nmsg is None else nmsg
        body = self.frame(self.payload(self.messages(nmsg)), cfg, **kw)
        return body + fcs(body), 0, "good"

    def max_bbo(self, cfg):
        # Largest untagged frame with 32-byte BBO messages only
        msgs = [self.message(BBO) for _ in range(45)]
        body = self.frame(self.payload(msgs), cfg, tagged=cfg["vlan_mode"] == 1, options=[])
        return body + fcs(body), 0, "max_bbo"

    def header_fault(self, cfg, reason):
        r = self.rng
        msgs = self.messages(r.randint(0, 3))
        pay = self.payload(msgs)
        if reason == "NOT_MCAST":
            body = self.frame(pay, cfg, dst_mac="02:11:22:33:44:55")
        elif reason == "VLAN":
            mode = cfg["vlan_mode"]
            if mode in (0, 3):
                body = self.frame(pay, cfg, tagged=True, vid=cfg["vlan_id"])
            elif mode == 1 and r.random() < 0.5:
                body = self.frame(pay, cfg, tagged=False)
            else:
                body = self.frame(pay, cfg, tagged=True, vid=(cfg["vlan_id"] + r.randint(1, 4095)) % 4096)
        elif reason == "ETHERTYPE":
            body = bytearray(self.frame(pay, cfg))
            at = 16 if body[12:14] == b"\x81\x00" else 12
            body[at:at + 2] = r.choice([b"\x86\xdd", b"\x08\x06", b"\x81\x00", b"\x08\x01"])
            body = bytes(body)
        elif reason == "IP_VERSION":
            if r.random() < 0.5:
                body = self.frame(pay, cfg, ip_kw=dict(version=r.choice([0, 5, 6, 15])))
            else:
                body = self.frame(pay, cfg, ip_kw=dict(ihl=r.randint(0, 4)), options=[])
        elif reason == "IP_FRAG":
            if r.random() < 0.5:
                body = self.frame(pay, cfg, ip_kw=dict(frag=r.randint(1, 8191)))
            else:
                body = self.frame(pay, cfg, ip_kw=dict(flags=1))
        elif reason == "IP_PROTO":
            body = self.frame(pay, cfg, ip_kw=dict(proto=r.choice([1, 6, 16, 18, 255])))
        elif reason == "GROUP":
            inside = [g for v, g in cfg["groups"] if v]
            body = self.frame(pay, cfg, group=r.choice([g for g in GROUPS + OUTSIDE_GROUPS
                                                        if g not in inside]))
        elif reason == "IP_CSUM":
            body = self.fix_csum(self.frame(pay, cfg), bad=True)
        elif reason == "UDP_PORT":
            body = self.frame(pay, cfg, dport=cfg["udp_port"] ^ (1 << r.randrange(16)))
        else:
            raise ValueError(reason)
        return body + fcs(body), 0, "drop_" + reason

    def fix_csum(self, body, bad):
        # Recompute the IP checksum over the bytes as they stand, then spoil it if asked
        body = bytearray(body)
        ip = 18 if body[12:14] == b"\x81\x00" else 14
        ihl = body[ip] & 0xF
        body[ip + 10:ip + 12] = b"\x00\x00"
        total = 0
        for i in range(ip, ip + 4 * ihl, 2):
            total += (body[i] << 8) | body[i + 1]
        while total >> 16:
            total = (total & 0xFFFF) + (total >> 16)
        value = (~total) & 0xFFFF
        if bad:
            value ^= 1 << self.rng.randrange(16)
        body[ip + 10:ip + 12] = struct.pack(">H", value)
        return bytes(body)

    def runt_header(self, cfg):
        body, _, _ = self.good(cfg, nmsg=1)
        cut = self.rng.randint(1, 64)
        return body[:cut], 0, "runt_header"

    def verdict_fault(self, cfg, reason):
        r = self.rng
        if reason == "FCS":
            frame, _, _ = self.good(cfg)
            frame = bytearray(frame)
            frame[r.randrange(len(frame))] ^= 1 << r.randrange(8)
            return bytes(frame), 0, "vrd_FCS"
        if reason == "MAC_ERR":
            frame, _, _ = self.good(cfg)
            return frame, 1, "vrd_MAC_ERR"
        if reason == "RUNT":
            body = self.frame(self.payload([]), cfg, tagged=False, options=[], pad=False)
            if r.random() < 0.5:
                # A longer frame cut to 53 to 63 bytes with a fresh FCS
                frame, _, _ = self.good(cfg, nmsg=r.randint(1, 4), tagged=False, options=[])
                body = frame[:r.randint(49, 59)]
            return body + fcs(body), 0, "vrd_RUNT"
        if reason == "TRUNC":
            frame, _, _ = self.good(cfg, nmsg=r.randint(2, 8))
            body = frame[:-4]
            if r.random() < 0.3:
                # One to three bytes short of the IP total length
                ip = 18 if body[12:14] == b"\x81\x00" else 14
                cut = ip + struct.unpack(">H", body[ip + 2:ip + 4])[0] - r.randint(1, 3)
            else:
                cut = r.randint(64, len(body) - 1)
            body = body[:cut]
            return body + fcs(body), 0, "vrd_TRUNC"
        if reason == "UDP_LEN":
            msgs = self.messages(r.randint(1, 4))
            pay = self.payload(msgs)
            wrong = r.choice([len(pay) + 8 - 4, len(pay) + 8 + 4, r.randint(0, 23),
                              len(pay) + 8 - r.randint(1, 3)])
            body = self.frame(pay, cfg, udp_len=wrong)
            if r.random() < 0.3:
                # IP and UDP lengths agree on a payload too short for the packet header
                body = self.frame(pay[:r.randint(0, 15)], cfg)
            return body + fcs(body), 0, "vrd_UDP_LEN"
        if reason == "MSG_FORMAT":
            msgs = self.messages(r.randint(1, 5))
            at = r.randrange(len(msgs))
            kind = r.randrange(3)
            if kind == 0:
                msgs[at] = self.message(r.choice([0, 5, 6, 0x81, 0xFF]), length=r.choice([8, 16, 24, 32]))
            elif kind == 1:
                mtype = r.choice([BBO, TRADE, STATUS, HEARTBEAT])
                wrong = r.choice([x for x in (0, 4, 8, 12, 16, 24, 32, 33, 64) if x != MSG_BYTES[mtype]])
                msgs[at] = self.message(mtype, length=wrong)[:MSG_BYTES[mtype]]
            else:
                # Last message runs past the payload end
                msgs = msgs[:at + 1]
                msgs[at] = msgs[at][:r.randrange(1, len(msgs[at]))]
            body = self.frame(self.payload(msgs, count=len(msgs)), cfg)
            return body + fcs(body), 0, "vrd_MSG_FORMAT"
        if reason == "MSG_COUNT":
            msgs = self.messages(r.randint(0, 5))
            kind = r.randrange(3)
            if kind == 0:
                count = len(msgs) + r.randint(1, 3)
            elif kind == 1 and msgs:
                count = r.randrange(len(msgs))
            else:
                count = len(msgs)
                msgs = msgs + [r.randbytes(r.choice([1, 2, 3, 4, 5, 7, 12]))]
            body = self.frame(self.payload(msgs, count=count), cfg)
            return body + fcs(body), 0, "vrd_MSG_COUNT"
        raise ValueError(reason)

    def mutant_frame(self, cfg):
        # A good frame with one byte changed and, most of the time, a matching FCS
        frame, _, _ = self.good(cfg)
        body = bytearray(frame[:-4])
        at = self.rng.randrange(len(body))
        body[at] ^= 1 << self.rng.randrange(8)
        body = bytes(body)
        tail = fcs(body) if self.rng.random() < 0.8 else frame[-4:]
        return body + tail, 0, "byte_flip"

    def noise(self):
        body = bytearray(self.rng.randbytes(self.rng.randint(1, 120)))
        if self.rng.random() < 0.7:
            body[0] |= 1
        return bytes(body), 0, "noise"


HEADER_REASONS = ["NOT_MCAST", "VLAN", "ETHERTYPE", "IP_VERSION", "IP_FRAG", "IP_PROTO",
                  "GROUP", "IP_CSUM", "UDP_PORT"]
VERDICT_REASONS = ["FCS", "MAC_ERR", "RUNT", "TRUNC", "UDP_LEN", "MSG_FORMAT", "MSG_COUNT"]


def test_frames(seed, total):
    """A mix of frames. Each item is (bytes, MAC error, label, config index)."""
    maker = FrameMaker(seed)
    r = maker.rng
    frames = []
    enabled = [i for i, c in enumerate(CONFIGS) if c["enable"]]
    for _ in range(total):
        pick = r.random()
        ci = r.choice(enabled)
        cfg = CONFIGS[ci]
        if pick < 0.30:
            item = maker.good(cfg)
        elif pick < 0.33:
            item = maker.max_bbo(cfg)
        elif pick < 0.55:
            item = maker.header_fault(cfg, r.choice(HEADER_REASONS))
        elif pick < 0.60:
            item = maker.runt_header(cfg)
        elif pick < 0.82:
            item = maker.verdict_fault(cfg, r.choice(VERDICT_REASONS))
        elif pick < 0.90:
            item = maker.mutant_frame(cfg)
        elif pick < 0.95:
            item = maker.noise()
        else:
            ci = 3
            item = maker.good(CONFIGS[0])
            item = (item[0], item[1], "disabled")
        frames.append((item[0], item[1], item[2], ci))
    return frames

"""Feed frames, scenario configuration and the stimulus file read by the top-level testbench."""

import random
import struct
import zlib

from scapy.layers.inet import IP, UDP, IPOption_NOP
from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Raw
from scapy.utils import wrpcap

MSG_BBO = 1
MSG_TRADE = 2
MSG_STATUS = 3
MSG_HEARTBEAT = 4

STATE_HALTED = 0
STATE_OPEN = 1
STATE_CLOSED = 2
STATE_AUCTION = 3

UDP_PORT = 30001
VLAN_ID = 100
GROUPS = ["239.1.1.1", "239.1.1.2"]
GROUP_OUTSIDE = "239.9.9.9"
SOURCE_MAC = "02:00:5e:10:00:01"
SOURCE_IP = "10.1.1.1"

MAX_FRAME_BYTES = 1518
ETH_MAX_BYTES = 1518
VLAN_TAG_BYTES = 4
MAX_PAYLOAD_BYTES = 1472
PKT_HDR_BYTES = 16
NUM_INSTRUMENTS = 1024
ASK_PX_LAST = 23

# Pace codes understood by the feed driver
PACE_FULL = 0
PACE_LINE_RATE = 1000


def bbo(inst, bid_qty, ask_qty, bid_px, ask_px, timestamp=0):
    return struct.pack("<BBHIIIiiQ", MSG_BBO, 0, 32, inst, bid_qty, ask_qty,
                       bid_px, ask_px, timestamp)


def trade(inst, qty, px, timestamp=0):
    return struct.pack("<BBHIIiQ", MSG_TRADE, 0, 24, inst, qty, px, timestamp)


def status(inst, state):
    return struct.pack("<BBHIB7x", MSG_STATUS, 0, 16, inst, state)


def heartbeat():
    return struct.pack("<BBH4x", MSG_HEARTBEAT, 0, 8)


def msg_type(msg):
    return msg[0]


def mcast_mac(group):
    octets = [int(x) for x in group.split(".")]
    return "01:00:5e:%02x:%02x:%02x" % (octets[1] & 0x7F, octets[2], octets[3])


def ip_hex(group):
    octets = [int(x) for x in group.split(".")]
    return (octets[0] << 24) | (octets[1] << 16) | (octets[2] << 8) | octets[3]


class Packet:
    """One sequenced packet; copies of it go out on either line."""

    def __init__(self, seq, msgs):
        self.seq = seq
        self.msgs = list(msgs)

    def payload(self):
        body = b"".join(self.msgs)
        return struct.pack("<QH6x", self.seq, len(self.msgs)) + body


class Frame:
    def __init__(self, line, at, data, packet, kind, err, pace, ifg, msg_offset):
        self.line = line
        self.at = at
        self.data = data
        self.packet = packet
        self.kind = kind
        self.err = err
        self.pace = pace
        self.ifg = ifg
        self.msg_offset = msg_offset

    @property
    def good(self):
        return self.kind == "good"

    def marks(self):
        """(message index, frame offset of the ask price's last byte) of every BBO."""
        out = []
        if self.packet is None:
            return out
        offset = self.msg_offset
        for index, msg in enumerate(self.packet.msgs):
            if msg_type(msg) == MSG_BBO:
                out.append((index, offset + ASK_PX_LAST))
            offset += len(msg)
        return out


class Scenario:
    def __init__(self, name, seed):
        self.name = name
        self.rng = random.Random(seed)
        self.seed = seed
        self.next_seq = 1
        self.frames = []
        self.insts = []
        self.pairs = {}
        self.fanout = []
        self.settings = {
            "gap_window": 2000,
            "band": 100000,
            "max_qty": 1000,
            "gross_limit": 1000000,
            "rate": 0,
            "burst": 0,
            "pend_timeout": 0xFFFFFF,
            "kill_on_legged": 1,
        }
        self.lines = [dict(enable=1, vlan_mode=2, vlan_id=VLAN_ID, udp_port=UDP_PORT),
                      dict(enable=1, vlan_mode=2, vlan_id=VLAN_ID, udp_port=UDP_PORT)]
        self.notes = []
        # instrument-table replacements, in order: (slot, new ID)
        self.replacements = []

    # configuration
    def add_inst(self, slot, inst_id=None, limit=100000):
        if inst_id is None:
            used = {i[1] for i in self.insts}
            inst_id = self.rng.randrange(1, 1 << 32)
            while inst_id in used:
                inst_id = self.rng.randrange(1, 1 << 32)
        self.insts.append((slot, inst_id, limit))
        return inst_id

    def add_pair(self, pair, slot_a, slot_b, beta=4096, k=4, theta_in=64, theta_out=16,
                 seed_var=16384, warm_len=8, qty_a=10, hedge_tol=1000,
                 cooldown=0, rate=0, burst=0, enable=1, lanes=None, weighted=None):
        self.pairs[pair] = dict(enable=enable, slot_a=slot_a, slot_b=slot_b, beta=beta, k=k,
                                theta_in=theta_in, theta_out=theta_out, seed_var=seed_var,
                                warm_len=warm_len, qty_a=qty_a,
                                hedge_tol=hedge_tol, cooldown=cooldown, rate=rate, burst=burst)
        # only entries given a WEIGHTED bit write a weighted line
        if weighted is not None:
            self.pairs[pair]["weighted"] = weighted
        lane_a, lane_b = lanes if lanes else (self.free_lane(slot_a), self.free_lane(slot_b))
        self.fanout.append((slot_a, lane_a, pair))
        if slot_b != slot_a:
            self.fanout.append((slot_b, lane_b, pair))

    def add_basket(self, pair, slot_a, slot_b, slot_c, beta_c=4096, on=1, lanes=None, **kw):
        """An entry with a leg c. Legs on one slot share its fan-out entry, and
        with on clear the entry starts as a pair that the test turns into a basket."""
        self.add_pair(pair, slot_a, slot_b, lanes=lanes[:2] if lanes else None, **kw)
        self.pairs[pair].update(basket=on, slot_c=slot_c, beta_c=beta_c)
        if slot_c not in (slot_a, slot_b):
            lane = lanes[2] if lanes else self.free_lane(slot_c)
            self.fanout.append((slot_c, lane, pair))

    def free_lane(self, slot):
        used = {lane for s, lane, _ in self.fanout if s == slot}
        for lane in range(4):
            if lane not in used:
                return lane
        raise ValueError("slot %d has four pairs already" % slot)

    # traffic
    def packet(self, msgs, seq=None):
        if seq is None:
            seq = self.next_seq
            self.next_seq += 1
        return Packet(seq, msgs)

    def skip_seq(self, count=1):
        self.next_seq += count

    def send(self, line, packet, at, vlan=False, ip_opt_words=0, group=GROUPS[0],
             udp_port=UDP_PORT, corrupt=None, err=0, pace=PACE_FULL, ifg=1, cut_after_ask=None):
        """Queue one copy of packet on line (0 = A, 1 = B) from cycle at. With
        cut_after_ask the frame ends one word after the word that holds the
        last byte of that message's ask price. The parser takes the last word
        for the FCS, so the ask price is the last field it forwards."""
        eth = Ether(dst=mcast_mac(group), src=SOURCE_MAC)
        options = [IPOption_NOP()] * (4 * ip_opt_words)
        ip = IP(src=SOURCE_IP, dst=group, ttl=16, flags="DF", options=options)
        udp = UDP(sport=40000 + line, dport=udp_port)
        body = packet.payload() if packet is not None else b""
        if vlan:
            pkt = eth / Dot1Q(vlan=VLAN_ID) / ip / udp / Raw(body)
        else:
            pkt = eth / ip / udp / Raw(body)
        data = bytes(pkt)
        msg_offset = len(data) - len(body) + PKT_HDR_BYTES
        udp_at = msg_offset - PKT_HDR_BYTES - 8
        kind = "good"
        # header damage that the FCS still covers
        if corrupt == "trunc":
            data = data[:len(data) - 8]
            kind = "trunc"
        elif corrupt == "udp_len":
            field = bytearray(data)
            struct.pack_into(">H", field, udp_at + 4, struct.unpack_from(">H", field, udp_at + 4)[0] + 4)
            data = bytes(field)
            kind = "udp_len"
        elif corrupt == "count":
            field = bytearray(data)
            struct.pack_into("<H", field, udp_at + 16, len(packet.msgs) + 1)
            data = bytes(field)
            kind = "count"
        if cut_after_ask is not None:
            ask_last = msg_offset + sum(len(m) for m in packet.msgs[:cut_after_ask]) + ASK_PX_LAST
            data = data[:(ask_last // 4 + 2) * 4]
            frame = Frame(line, at, data, packet, "cut", err, pace, ifg, msg_offset)
            self.frames.append(frame)
            return frame
        if len(data) < 60:
            data = data + bytes(60 - len(data))
        fcs = zlib.crc32(data) & 0xFFFFFFFF
        data = data + struct.pack("<I", fcs)
        if len(data) > ETH_MAX_BYTES + (VLAN_TAG_BYTES if vlan else 0):
            kind = "long"
        if corrupt == "fcs":
            tail = bytearray(data)
            tail[-1] ^= 0x40
            data = bytes(tail)
            kind = "fcs"
        elif corrupt == "tail":
            tail = bytearray(data)
            tail[-5] ^= 0x01
            data = bytes(tail)
            kind = "fcs"
        elif corrupt == "payload":
            tail = bytearray(data)
            tail[msg_offset + 4] ^= 0x01
            data = bytes(tail)
            kind = "fcs"
        if err:
            kind = "mac_err"
        if group not in GROUPS or udp_port != UDP_PORT:
            kind = "filtered"
        frame = Frame(line, at, data, packet, kind, err, pace, ifg, msg_offset)
        self.frames.append(frame)
        return frame

    def send_both(self, packet, at, skew=0, **kw):
        first = self.send(0, packet, at, **kw)
        second = self.send(1, packet, at + skew, **kw)
        return first, second

    @staticmethod
    def frame_words(packet, vlan=False, ip_opt_words=0):
        size = 14 + (4 if vlan else 0) + 20 + 4 * ip_opt_words + 8 + len(packet.payload()) + 4
        return (max(size, 64) + 3) // 4

    # output
    def write(self, path):
        with open(path, "w") as out:
            out.write("# %s, seed %d, generated by dv/tests/cases/top_cases.py\n"
                      % (self.name, self.seed))
            for note in self.notes:
                out.write("# %s\n" % note)
            for key, value in self.settings.items():
                out.write("set %s %d\n" % (key, value))
            for index, line in enumerate(self.lines):
                out.write("line %d %d %d %d %d\n" % (index, line["enable"], line["vlan_mode"],
                                                     line["vlan_id"], line["udp_port"]))
                for gindex, group in enumerate(GROUPS):
                    out.write("group %d %d %08x\n" % (index, gindex, ip_hex(group)))
            for slot, inst_id, limit in self.insts:
                out.write("inst %d %08x %d\n" % (slot, inst_id, limit))
            for pair, cfg in sorted(self.pairs.items()):
                out.write("pair %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n" % (
                    pair, cfg["enable"], cfg["slot_a"], cfg["slot_b"], cfg["beta"], cfg["k"],
                    cfg["theta_in"], cfg["theta_out"], cfg["seed_var"], cfg["warm_len"],
                    cfg["qty_a"], cfg["hedge_tol"], cfg["cooldown"], cfg["rate"],
                    cfg["burst"]))
                if "slot_c" in cfg:
                    out.write("basket %d %d %d %d\n" % (pair, cfg["basket"], cfg["slot_c"],
                                                       cfg["beta_c"]))
                if "weighted" in cfg:
                    out.write("weighted %d %d\n" % (pair, cfg["weighted"]))
            for slot, lane, pair in self.fanout:
                out.write("fanout %d %d %d\n" % (slot, lane, pair))
            for slot, inst_id in self.replacements:
                out.write("replace %d %08x\n" % (slot, inst_id))
            for line in (0, 1):
                for frame in (f for f in self.frames if f.line == line):
                    seq = frame.packet.seq if frame.packet is not None else 0
                    count = len(frame.packet.msgs) if frame.packet is not None else 0
                    words = (len(frame.data) + 3) // 4
                    out.write("frame %d %d %d %d %d %s %d %d %d %d\n" % (
                        frame.line, frame.at, frame.ifg, frame.pace, frame.err, frame.kind,
                        len(frame.data), seq, count, len(frame.marks())))
                    for index, offset in frame.marks():
                        out.write("mark %d %d\n" % (index, offset))
                    padded = frame.data + bytes(4 * words - len(frame.data))
                    for start in range(0, words, 16):
                        row = []
                        for word in range(start, min(start + 16, words)):
                            value = struct.unpack_from("<I", padded, 4 * word)[0]
                            row.append("%08x" % value)
                        out.write(" ".join(row) + "\n")
            out.write("end\n")
        for line in (0, 1):
            frames = [Ether(f.data) for f in self.frames if f.line == line]
            if frames:
                wrpcap("%s.%s.pcap" % (path.rsplit(".", 1)[0], "ab"[line]), frames)


class Quotes:
    """Top-of-book state per instrument, giving BBO messages that move the mid."""

    def __init__(self, rng):
        self.rng = rng
        self.mid = {}

    def set(self, inst, mid):
        self.mid[inst] = mid

    def bbo(self, inst, move=0, half_spread=1, qty=100):
        self.mid[inst] = self.mid.get(inst, 10000) + move
        mid = self.mid[inst]
        return bbo(inst, qty, qty, mid - half_spread, mid + half_spread,
                   self.rng.randrange(1 << 40))

    def sized(self, inst, bid_qty, ask_qty, move=0, below=1, above=1):
        """A BBO with the quantities given, bid and ask below and above the mid."""
        self.mid[inst] = self.mid.get(inst, 10000) + move
        mid = self.mid[inst]
        return bbo(inst, bid_qty, ask_qty, mid - below, mid + above, self.rng.randrange(1 << 40))

    def noisy(self, inst, noise=1):
        base = self.mid.get(inst, 10000)
        step = self.rng.choice([-noise, noise])
        msg = bbo(inst, 100, 100, base + step - 1, base + step + 1, self.rng.randrange(1 << 40))
        return msg

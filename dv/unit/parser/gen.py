#!/usr/bin/env python3
"""Port stimulus and expected parser output for the parser testbench."""

import argparse
import os
import random
import sys
from collections import Counter

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "..", "tests", "cases", "parser"))

import frames  # noqa: E402
import model  # noqa: E402
from scapy.utils import PcapWriter  # noqa: E402

SEED = 20261220
NUM_FRAMES = 2400
KEEP = {1: 0x1, 2: 0x3, 3: 0x7, 0: 0xF}
KIND = {"H": 0, "F": 1, "V": 2, "D": 3, "E": 4}


def pack_cfg(cfg):
    value = cfg["enable"]
    value = (value << 2) | cfg["vlan_mode"]
    value = (value << 12) | cfg["vlan_id"]
    value = (value << 16) | cfg["udp_port"]
    valid = sum(v << g for g, (v, _) in enumerate(cfg["groups"]))
    value = (value << 8) | valid
    for _, addr in reversed(cfg["groups"]):
        value = (value << 32) | addr
    return value


class Stream:
    def __init__(self, rng):
        self.rng = rng
        self.rows = []
        self.init_done = 1
        self.capture = []

    def idle(self, n, rst_n=1, valid_in_reset=False):
        r = self.rng
        for _ in range(n):
            self.rows.append(model.Row(
                rst_n=rst_n, valid=int(valid_in_reset and r.random() < 0.5), data=r.getrandbits(32),
                keep=r.randrange(16), last=r.randrange(2), err=r.randrange(2),
                init_done=self.init_done, cfg=r.randrange(len(frames.CONFIGS))))

    def words(self, data):
        out = []
        for at in range(0, len(data), 4):
            chunk = data[at:at + 4]
            fill = self.rng.randbytes(4 - len(chunk))
            out.append((int.from_bytes(chunk + fill, "little"), KEEP[len(chunk) % 4]))
        return out

    def send(self, data, err, cfg, gaps, cfg_switch, cut_at=None):
        """Send one frame. With cut_at, stop before that word and return the rest."""
        r = self.rng
        self.capture.append(data)
        words = self.words(data)
        switch_at = r.randrange(1, len(words)) if cfg_switch and len(words) > 1 else None
        current = cfg
        for i, (value, keep) in enumerate(words):
            if cut_at is not None and i == cut_at:
                return words[i:]
            while gaps and r.random() < 0.2:
                self.idle(1)
                self.rows[-1].cfg = current
            if i == switch_at:
                current = r.choice([c for c in range(len(frames.CONFIGS)) if c != cfg])
            last = i == len(words) - 1
            self.rows.append(model.Row(
                rst_n=1, valid=1, data=value, keep=keep if last else r.randrange(16), last=int(last),
                err=err if last else int(r.random() < 0.05), init_done=self.init_done, cfg=current))
        return []

    def send_words(self, words, err):
        for i, (value, keep) in enumerate(words):
            last = i == len(words) - 1
            self.rows.append(model.Row(rst_n=1, valid=1, data=value, keep=keep if last else 0xF,
                                       last=int(last), err=err if last else 0,
                                       init_done=self.init_done, cfg=0))


def long_frames(seed):
    """Frames around the Ethernet maximum, tagged and untagged, as (bytes, MAC error).

    Each is a good frame of BBOs padded to its length, so only the length can
    fail it. The far longer ones carry messages past the maximum."""
    maker = frames.FrameMaker(seed)
    cfg = frames.CONFIGS[0]
    out = []
    for tagged in (False, True):
        limit = model.MAX_FRAME_TAGGED if tagged else model.MAX_FRAME
        overhead = (18 if tagged else 14) + 20 + 8 + 16 + 4
        for size in (limit - 1, limit, limit + 1, limit + 2, limit + 3, limit + 4, limit + 5,
                     limit + 64, 2622, 9022):
            nmsg = (size - overhead) // 32
            msgs = [maker.message(frames.BBO) for _ in range(nmsg)]
            body = maker.frame(maker.payload(msgs), cfg, tagged=tagged, options=[], pad=False)
            body += maker.rng.randbytes(size - 4 - len(body))
            out.append((body + frames.fcs(body), 0))
        # The FCS and a MAC error still come first
        body = maker.frame(maker.payload([maker.message(frames.BBO) for _ in range(60)]), cfg,
                           tagged=tagged, options=[], pad=False)
        out.append((body + bytes(4), 0))
        out.append((body + frames.fcs(body), 1))
    return out


def build(seed, count):
    rng = random.Random(seed)
    stream = Stream(rng)
    items = frames.test_frames(seed, count)

    # Start in reset with the tables not yet ready
    stream.init_done = 0
    stream.idle(4, rst_n=0)
    stream.idle(3)
    reset_points = set(rng.sample(range(20, count - 5), 14))
    init_low = set(range(0, 12)) | set(range(count // 2, count // 2 + 6))

    for n, (data, err, _label, ci) in enumerate(items):
        stream.init_done = 0 if n in init_low else 1
        gaps = rng.random() < 0.5
        switch = rng.random() < 0.1
        if n in reset_points:
            # Reset in the middle of this frame, 1 to 3 cycles, sometimes with valid high
            cut = rng.randrange(0, max(1, len(data) // 4))
            rest = stream.send(data, err, ci, gaps, False, cut_at=cut)
            stream.idle(rng.randint(1, 3), rst_n=0, valid_in_reset=True)
            stream.init_done = 1
            if rest and rng.random() < 0.5:
                # The MAC goes on with the cut frame, seen as a new frame start
                stream.send_words(rest, err)
            # A frame in the first cycle after reset
            data2, err2, _label2 = frames.FrameMaker(seed + n).good(frames.CONFIGS[0])
            stream.send(data2, err2, 0, False, False)
        else:
            stream.send(data, err, ci, gaps, switch)
        if rng.random() < 0.5:
            stream.idle(rng.randint(1, 4))

    # At the length limit, one byte and one word over, and far over
    for data, err in long_frames(seed + 1):
        stream.send(data, err, 0, rng.random() < 0.5, False)
        stream.idle(rng.randint(0, 3))
    stream.idle(8)
    return stream


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--frames", type=int, default=NUM_FRAMES)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    stream = build(args.seed, args.frames)
    rows = stream.rows
    cfgs = [model.LineCfg(enable=bool(c["enable"]), vlan_mode=c["vlan_mode"],
                          vlan_id=c["vlan_id"], udp_port=c["udp_port"], groups=c["groups"])
            for c in frames.CONFIGS]
    events = model.expected_events(rows, cfgs)

    with open(os.path.join(args.out, "cfg.txt"), "w") as f:
        for c in frames.CONFIGS:
            f.write("%x\n" % pack_cfg(c))
    # The frames as sent, FCS included, for a look with any capture reader
    writer = PcapWriter(os.path.join(args.out, "frames.pcap"), linktype=1, sync=False)
    for data in stream.capture:
        writer.write(data)
    writer.close()
    with open(os.path.join(args.out, "stim.txt"), "w") as f:
        for row in rows:
            f.write("%x %x %08x %x %x %x %x %x\n" % (row.rst_n, row.valid, row.data, row.keep,
                                                    row.last, row.err, row.init_done, row.cfg))
    with open(os.path.join(args.out, "expect.txt"), "w") as f:
        for ev in events:
            values = list(ev[2:]) + [0] * (7 - len(ev[2:]))
            f.write("%x %x %s\n" % (KIND[ev[0]], ev[1], " ".join("%x" % v for v in values)))

    # The stimulus must reach every drop reason and verdict
    drops = Counter(model.DROP_NAMES[e[2]] for e in events if e[0] == "D")
    verdicts = Counter(model.VRD_NAMES[e[3]] for e in events if e[0] == "V")
    mtypes = Counter(e[4] for e in events if e[0] == "F" and e[5] == 0)
    missing = ([n for n in model.DROP_NAMES.values() if n not in drops] +
               [n for n in model.VRD_NAMES.values() if n not in verdicts] +
               ["type %d" % t for t in model.MSG_BYTES if t not in mtypes])
    print("gen: %d cycles, %d frames, %d headers, %d fields" % (
        len(rows), sum(1 for e in events if e[0] == "E"), sum(1 for e in events if e[0] == "H"),
        sum(1 for e in events if e[0] == "F")))
    print("gen: drops " + " ".join("%s=%d" % kv for kv in sorted(drops.items())))
    print("gen: verdicts " + " ".join("%s=%d" % kv for kv in sorted(verdicts.items())))
    if missing:
        print("gen: stimulus misses " + ", ".join(missing))
        sys.exit(1)


if __name__ == "__main__":
    main()

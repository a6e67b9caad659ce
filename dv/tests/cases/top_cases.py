#!/usr/bin/env python3
"""Feed captures and scenario settings for the top-level tests."""

import argparse
import functools
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ut_feed as uf  # noqa: E402

BBO_PER_MAX_FRAME = (uf.MAX_PAYLOAD_BYTES - uf.PKT_HDR_BYTES) // 32


class Case(uf.Scenario):
    """Scenario with a running cycle cursor and quote state."""

    def __init__(self, name, seed):
        super().__init__(name, seed)
        self.t = 200
        self.quotes = uf.Quotes(self.rng)
        self.layout = 0

    def emit(self, msgs, a=None, b=None, skew=0, idle=40, pace=uf.PACE_FULL, seq=None,
             **common):
        """Send one packet on the lines given (a, b are per-line overrides or
        False to leave that line out) and move the cursor past it."""
        pkt = self.packet(msgs, seq)
        a = {} if a is None else a
        b = {} if b is None else b
        words = self.frame_words(pkt, common.get("vlan", False), common.get("ip_opt_words", 0))
        for line, extra in ((0, a), (1, b)):
            if extra is False:
                continue
            kw = dict(common)
            kw.update(extra)
            self.send(line, pkt, self.t + (skew if line == 1 else 0), pace=pace, **kw)
        if pace == uf.PACE_LINE_RATE:
            self.t += (words + uf.IFG_WORDS_LR) * 3600 // 3125 + 2
        else:
            self.t += words * 1000 // (1000 - pace) + idle
        return pkt

    def next_layout(self):
        """Cycle through VLAN and IP option layouts."""
        layouts = [(False, 0), (True, 0), (False, 1), (True, 3), (False, 10)]
        vlan, opts = layouts[self.layout % len(layouts)]
        group = uf.GROUPS[(self.layout // len(layouts)) % len(uf.GROUPS)]
        self.layout += 1
        return dict(vlan=vlan, ip_opt_words=opts, group=group)

    def open_all(self, ids, **kw):
        msgs = [uf.status(i, uf.STATE_OPEN) for i in ids]
        while msgs:
            self.emit(msgs[:40], **kw)
            msgs = msgs[40:]

    def warm(self, ids, rounds, per_frame=8, **kw):
        msgs = []
        for _ in range(rounds):
            for inst in ids:
                msgs.append(self.quotes.noisy(inst))
        while msgs:
            self.emit(msgs[:per_frame], **dict(self.next_layout(), **kw))
            msgs = msgs[per_frame:]


uf.IFG_WORDS_LR = 5


def pairs_on(case, slot_x, slots_y, first_pair, **kw):
    for lane, slot_y in enumerate(slots_y):
        case.add_pair(first_pair + lane, slot_x, slot_y, **kw)


def make_ids(case, count, limit=100000):
    return [case.add_inst(slot, limit=limit) for slot in range(count)]


def set_mids(case, ids, base=10000, step=100):
    for index, inst in enumerate(ids):
        case.quotes.set(inst, base + step * index)


def paired_ids(case, pairs, extra=0):
    """Instruments in slots 0 up, priced apart, with pair p on slots 2p and
    2p + 1; extra instruments follow the pairs' legs."""
    ids = make_ids(case, 2 * pairs + extra)
    set_mids(case, ids)
    for index in range(pairs):
        case.add_pair(index, 2 * index, 2 * index + 1)
    return ids


def filler(case, count):
    kinds = [lambda: uf.heartbeat(),
             lambda: uf.trade(0x7000_0001, 5, 9999, case.rng.randrange(1 << 40)),
             lambda: uf.status(0x7000_0002, uf.STATE_OPEN)]
    return [kinds[case.rng.randrange(len(kinds))]() for _ in range(count)]


# ---------------------------------------------------------------------------
# Cases
# ---------------------------------------------------------------------------

def case_main_path():
    c = Case("main_path", 101)
    ids = make_ids(c, 6)
    set_mids(c, ids)
    pairs_on(c, 0, [1, 2], 0)
    c.add_pair(2, 3, 4, beta=-4096)
    c.add_pair(3, 5, 0, beta=6144, k=6)
    c.open_all(ids, skew=20)
    c.warm(ids, 12, skew=20, pace=100)
    for round_index in range(6):
        inst = ids[[0, 3, 5][round_index % 3]]
        move = 60 if round_index % 2 == 0 else -60
        msgs = filler(c, 2) + [c.quotes.bbo(inst, move)] + filler(c, 1)
        c.emit(msgs, skew=20, pace=100, **c.next_layout())
        # frames outside the filter or on another port must be dropped
        other = c.packet([c.quotes.bbo(ids[1], 500)], seq=1_000_000 + round_index)
        c.send(round_index % 2, other, c.t, group=uf.GROUP_OUTSIDE)
        c.t += 60
        other = c.packet([c.quotes.bbo(ids[2], 500)], seq=2_000_000 + round_index)
        c.send(1 - round_index % 2, other, c.t, udp_port=uf.UDP_PORT + 1)
        c.t += 300
        c.warm(ids, 3, skew=20, pace=100)
        exit_packet = c.emit([c.quotes.bbo(inst, -move)] + filler(c, 3), skew=20, pace=100)
        c.t += 300
        c.warm(ids, 6, skew=20, pace=100)
        # the same line delivers an old packet again, which must be dropped
        c.send(round_index % 2, exit_packet, c.t)
        c.t += 200
    return c


def tie_fcs_rounds(name, seed, trigger_first, note):
    """Three rounds in which line A's copy of the trigger packet fails FCS and
    line B's copy arrives in the same cycle and is replayed."""
    c = Case(name, seed)
    ids = make_ids(c, 4)
    set_mids(c, ids)
    pairs_on(c, 0, [1, 2, 3], 0)
    c.open_all(ids)
    c.warm(ids, 12)
    for round_index in range(3):
        move = 60 if round_index % 2 == 0 else -60
        if trigger_first:
            msgs = [c.quotes.bbo(ids[0], move)] + [c.quotes.noisy(ids[3]) for _ in range(20)]
        else:
            msgs = [c.quotes.noisy(ids[3]) for _ in range(20)]
            msgs += [c.quotes.bbo(ids[0], move)] + filler(c, 2)
        c.emit(msgs, a=dict(corrupt="fcs"), b={}, skew=0)
        c.t += 400
        c.emit([c.quotes.bbo(ids[0], -move)])
        c.t += 400
        c.warm(ids, 6)
    c.notes.append(note)
    return c


def case_tie_fcs():
    # the trigger sits after 20 messages, so that the pairs have left the
    # aborted entry before B's replayed copy reaches it
    return tie_fcs_rounds("tie_fcs", 102, False,
                          "line A's copy of every trigger packet fails FCS; B's copy arrives in the same cycle")


def case_skew_loss():
    c = Case("skew_loss", 103)
    c.settings["gap_window"] = 3000
    ids = make_ids(c, 4)
    set_mids(c, ids)
    pairs_on(c, 0, [1, 2], 0)
    skew = 400
    c.open_all(ids, skew=skew)
    c.warm(ids, 12, skew=skew, pace=50)
    # a trigger lost on A, then one lost on B, each way round twice
    for round_index in range(4):
        move = 60 if round_index % 2 == 0 else -60
        lost = dict(a=False) if round_index % 2 == 0 else dict(b=False)
        c.emit([c.quotes.bbo(ids[0], move)] + filler(c, 4), skew=skew, pace=50, **lost)
        c.warm(ids, 1, skew=skew, pace=50)
        c.t += 600
        c.emit([c.quotes.bbo(ids[0], -move)] + filler(c, 2), skew=skew, pace=50)
        c.t += 600
        c.warm(ids, 6, skew=skew, pace=50)
    return c


def case_loss_both():
    c = Case("loss_both", 104)
    c.settings["gap_window"] = 600
    ids = make_ids(c, 4)
    set_mids(c, ids)
    pairs_on(c, 0, [1, 2], 0)
    c.open_all(ids, skew=30)
    c.warm(ids, 12, skew=30)
    # packet lost on both lines, then a trigger that must wait for fresh quotes
    c.emit([c.quotes.bbo(ids[0], 60)], a=False, b=False)
    c.emit([c.quotes.bbo(ids[0], 0)] + filler(c, 2), skew=30)
    c.t += 1500
    c.emit([c.quotes.bbo(ids[0], -60)], skew=30)
    c.warm(ids, 12, skew=30)
    c.emit([c.quotes.bbo(ids[0], 60)], skew=30)
    c.t += 400
    c.emit([c.quotes.bbo(ids[0], -60)], skew=30)
    c.warm(ids, 4, skew=30)
    # window expiry with reordering: a later packet arrives first on both lines
    first = c.packet([c.quotes.bbo(ids[1], 0)])
    second = c.packet([c.quotes.bbo(ids[2], 0)])
    c.send(0, second, c.t)
    c.send(1, second, c.t + 10)
    c.t += 300
    c.send(0, first, c.t)
    c.send(1, first, c.t + 10)
    c.t += 1500
    c.warm(ids, 6, skew=30)
    return c


def case_multi_trigger():
    c = Case("multi_trigger", 105)
    ids = paired_ids(c, 4, extra=4)
    pairs_on(c, 8, [9, 10, 11, 1], 4)
    c.open_all(ids)
    c.warm(ids, 12)
    for round_index in range(2):
        move = 60 if round_index == 0 else -60
        msgs = []
        for index in range(BBO_PER_MAX_FRAME):
            if index in (3, 14, 25, 36):
                msgs.append(c.quotes.bbo(ids[2 * ((index - 3) // 11)], move))
            elif index == 40:
                msgs.append(c.quotes.bbo(ids[8], move))
            else:
                msgs.append(c.quotes.noisy(ids[1 + 2 * (index % 4)]))
        msgs.append(uf.status(ids[0], uf.STATE_OPEN))
        c.emit(msgs)
        c.t += 600
        c.emit([c.quotes.bbo(ids[i], -move) for i in (0, 2, 4, 6, 8)])
        c.t += 600
        c.warm(ids, 10)
    return c


def case_fcs_after_start():
    c = Case("fcs_after_start", 106)
    ids = paired_ids(c, 4)
    c.open_all(ids, skew=400)
    c.warm(ids, 12, skew=400)
    msgs = [c.quotes.bbo(ids[2 * i], 60) for i in range(4)]
    msgs += [c.quotes.noisy(ids[1]) for _ in range(30)]
    # A's copy fails FCS long after the groups started; B's good copy comes later
    c.emit(msgs, a=dict(corrupt="fcs"), skew=400)
    c.t += 800
    c.emit([c.quotes.bbo(ids[2 * i], -60) for i in range(4)], skew=400)
    c.t += 600
    c.warm(ids, 10, skew=400)
    # MAC error on A and a corrupt payload on B: the packet is lost for good
    msgs = [c.quotes.bbo(ids[2 * i], 60) for i in range(4)] + filler(c, 20)
    c.emit(msgs, a=dict(err=1), b=dict(corrupt="payload"), skew=400)
    c.t += 3000
    c.warm(ids, 10, skew=400)
    c.settings["gap_window"] = 1500
    return c


def case_stale_leg():
    c = Case("stale_leg", 107)
    ids = make_ids(c, 4)
    set_mids(c, ids)
    pairs_on(c, 0, [1, 2, 3], 0)
    c.open_all(ids)
    c.warm(ids, 12)
    # leg b of pair 0 loses a side, pair 1's crosses; pair 2 stays fresh
    q1 = c.quotes.mid[ids[1]]
    q2 = c.quotes.mid[ids[2]]
    c.emit([uf.bbo(ids[1], 0, 100, q1 - 1, q1 + 1), uf.bbo(ids[2], 100, 100, q2 + 3, q2 - 3)])
    c.emit([c.quotes.bbo(ids[0], 60)] + filler(c, 2))
    c.t += 400
    c.emit([c.quotes.bbo(ids[0], -60)])
    c.t += 400
    c.warm([ids[0], ids[3]], 6)
    # fresh quotes bring both pairs back
    c.warm(ids, 12)
    c.emit([c.quotes.bbo(ids[0], -60)])
    c.t += 400
    c.emit([c.quotes.bbo(ids[0], 60)])
    c.t += 400
    return c


def case_four_pairs_limit():
    c = Case("four_pairs_limit", 108)
    ids = make_ids(c, 5)
    c.insts[0] = (0, ids[0], 25)
    set_mids(c, ids)
    pairs_on(c, 0, [1, 2, 3, 4], 0, qty_a=10)
    c.open_all(ids)
    c.warm(ids, 12)
    for move in (60, -60, -60, 60):
        c.emit([c.quotes.bbo(ids[0], move)] + filler(c, 2))
        c.t += 500
        c.warm(ids, 8)
    return c


def case_reports():
    c = Case("reports", 109)
    c.settings["kill_on_legged"] = 0
    ids = make_ids(c, 2)
    set_mids(c, ids)
    c.add_pair(0, 0, 1, qty_a=12, hedge_tol=4)
    c.open_all(ids)
    c.warm(ids, 12)
    for round_index in range(6):
        move = 60 if round_index % 2 == 0 else -60
        c.emit([c.quotes.bbo(ids[0], move)])
        c.t += 500
        c.warm(ids, 2)
        c.emit([c.quotes.bbo(ids[0], -move)])
        c.t += 500
        c.warm(ids, 14)
    return c


def case_kill_mid_burst():
    c = Case("kill_mid_burst", 110)
    ids = paired_ids(c, 5)
    c.open_all(ids)
    c.warm(ids, 12)
    msgs = [c.quotes.bbo(ids[2 * i], 60) for i in range(5)] + filler(c, 40)
    c.emit(msgs)
    c.t += 2500
    c.emit([c.quotes.bbo(ids[2 * i], -60) for i in range(5)])
    c.warm(ids, 12)
    msgs = [c.quotes.bbo(ids[2 * i], -60) for i in range(5)] + filler(c, 40)
    c.emit(msgs)
    c.t += 600
    c.warm(ids, 4)
    return c


def case_backpressure():
    c = Case("backpressure", 111)
    ids = paired_ids(c, 4)
    pairs_on(c, 0, [3, 5, 7], 4)
    c.open_all(ids, skew=10)
    c.warm(ids, 12, skew=10)
    for round_index in range(6):
        move = 60 if round_index % 2 == 0 else -60
        c.emit([c.quotes.bbo(ids[2 * i], move) for i in range(4)] + filler(c, 6), skew=10)
        c.t += 300
        c.warm(ids, 6, skew=10)
    return c


def line_rate_setup(c, count_inst):
    ids = make_ids(c, count_inst)
    set_mids(c, ids, step=10)
    pair = 0
    # instrument i is leg a of pairs 2i and 2i+1 and leg b of two more
    for index in range(count_inst):
        for offset in (1, 2):
            c.add_pair(pair, index, (index + offset) % count_inst, theta_in=64, warm_len=16,
                       lanes=(len([f for f in c.fanout if f[0] == index]),
                              len([f for f in c.fanout if f[0] == (index + offset) % count_inst])))
            pair += 1
    return ids


def line_rate_frames(c, ids, frames, skew=24, moves=25):
    for frame_index in range(frames):
        msgs = []
        for index in range(BBO_PER_MAX_FRAME):
            inst = ids[c.rng.randrange(len(ids))]
            move = 0
            if c.rng.randrange(moves) == 0:
                move = c.rng.choice([-40, 40])
            msgs.append(c.quotes.bbo(inst, move) if move else c.quotes.noisy(inst))
        msgs.append(uf.status(ids[frame_index % len(ids)], uf.STATE_OPEN))
        c.emit(msgs, skew=skew, pace=uf.PACE_LINE_RATE)


def case_line_rate():
    c = Case("line_rate", 112)
    ids = line_rate_setup(c, 128)
    c.open_all(ids, skew=24)
    line_rate_frames(c, ids, 60)
    return c


def case_commit_decisive():
    c = Case("commit_decisive", 113)
    ids = paired_ids(c, 4)
    c.open_all(ids)
    c.warm(ids, 12)
    for round_index in range(8):
        move = 60 if round_index % 2 == 0 else -60
        pair = round_index % 4
        msgs = filler(c, 10) + [c.quotes.bbo(ids[2 * pair], move)] + filler(c, 10)
        c.emit(msgs)
        c.t += 500
        c.emit([c.quotes.bbo(ids[2 * pair], -move)])
        c.t += 500
        c.warm(ids, 6)
    c.notes.append("the test times a COMMIT write onto each trigger's ask price")
    return c


def case_log_overflow():
    """Line rate on 32 instruments, for more decisions than the log ring holds."""
    c = Case("log_overflow", 124)
    ids = line_rate_setup(c, 32)
    c.open_all(ids)
    line_rate_frames(c, ids, 200, skew=0)
    return c


def case_commit_random():
    c = Case("commit_random", 114)
    ids = line_rate_setup(c, 32)
    c.open_all(ids)
    line_rate_frames(c, ids, 1330, skew=0)
    return c


def case_reset_traffic():
    c = Case("reset_traffic", 115)
    ids = make_ids(c, 4)
    set_mids(c, ids)
    pairs_on(c, 0, [1, 2, 3], 0)
    c.open_all(ids, skew=12)
    c.warm(ids, 12, skew=12, pace=80)
    for round_index in range(16):
        move = 60 if round_index % 2 == 0 else -60
        # the book is halted again after a reset, so every round reopens it
        c.open_all(ids, skew=12, pace=80)
        c.emit([c.quotes.bbo(ids[0], move)] + filler(c, 30), skew=12, pace=80)
        c.warm(ids, 8, skew=12, pace=80)
        c.t += 400
    return c


def case_reset_after():
    """Traffic that starts in the first cycle after reset ends, on both lines."""
    c = Case("reset_after", 116)
    ids = make_ids(c, 4)
    set_mids(c, ids)
    pairs_on(c, 0, [1, 2, 3], 0)
    c.t = 0
    c.emit([c.quotes.bbo(ids[0], 0)] + filler(c, 4), idle=0)
    c.t = 6000
    c.open_all(ids, skew=12)
    c.warm(ids, 14, skew=12)
    for round_index in range(4):
        move = 60 if round_index % 2 == 0 else -60
        c.emit([c.quotes.bbo(ids[0], move)] + filler(c, 3), skew=12)
        c.t += 300
        c.warm(ids, 8, skew=12)
    for frame in c.frames[:2]:
        frame.ifg = 0
    return c


def place_trigger(c, trigger, position, filler_id, opts=0):
    """The messages of a frame with the trigger first, in the middle or last."""
    if position == "first":
        return [trigger] + filler(c, 3)
    if position == "middle":
        msgs = [c.quotes.noisy(filler_id) for _ in range(20)] + [trigger]
        return msgs + [c.quotes.noisy(filler_id) for _ in range(20)]
    # as many messages as fit the Ethernet maximum with this layout
    room = (uf.MAX_PAYLOAD_BYTES - 4 * opts - uf.PKT_HDR_BYTES) // 32
    return [c.quotes.noisy(filler_id) for _ in range(room - 1)] + [trigger]


def case_latency():
    c = Case("latency", 117)
    ids = make_ids(c, 6)
    set_mids(c, ids)
    # instrument 0 is in four pairs, one lane each; the other legs decide
    # which pair may enter, by their trading state
    pairs_on(c, 0, [1, 2, 3, 4], 0)
    c.open_all(ids)
    c.warm(ids[:5], 12)
    layouts = [(False, 0), (True, 0), (False, 1), (True, 10)]
    sample = 0
    for vlan, opts in layouts:
        for lane in range(4):
            for position in ("first", "middle", "last"):
                states = [uf.status(ids[1 + j], uf.STATE_OPEN if j == lane else uf.STATE_HALTED)
                          for j in range(4)]
                c.emit(states)
                move = 60 if sample % 2 == 0 else -60
                sample += 1
                trigger = c.quotes.bbo(ids[0], move)
                msgs = place_trigger(c, trigger, position, ids[5], opts)
                c.emit(msgs, vlan=vlan, ip_opt_words=opts)
                c.t += 300
                c.emit([c.quotes.bbo(ids[0], -move)], vlan=vlan, ip_opt_words=opts)
                c.t += 300
                c.warm(ids[:5], 8)
    return c


def case_drain_commit():
    c = Case("drain_commit", 118)
    ids = make_ids(c, 4)
    set_mids(c, ids)
    # pair 0 never exits on its own, so it holds its entry until drained
    c.add_pair(0, 0, 1, theta_out=0)
    c.add_pair(1, 2, 3)
    c.open_all(ids)
    c.warm(ids, 12)
    c.emit([c.quotes.bbo(ids[0], 60)] + filler(c, 2))
    c.t += 600
    # steady quotes while the test refuses, drains and commits
    for _ in range(30):
        c.warm(ids, 2)
        c.t += 200
    for move in (60, -60, -60, 60):
        c.emit([c.quotes.bbo(ids[0], move)] + filler(c, 2))
        c.t += 500
        c.warm(ids, 6)
    c.notes.append("the test changes pair 0's hedge ratio while it holds a position")
    return c


def case_table_updates():
    """Instruments 6 and 7 and pair 2 are set up by the test under traffic,
    and instrument 5 is deleted; they come last in the file."""
    c = Case("table_updates", 119)
    ids = make_ids(c, 8)
    set_mids(c, ids)
    c.add_pair(0, 0, 1)
    c.add_pair(1, 2, 3)
    c.add_pair(2, 6, 7)
    c.open_all(ids[:6])
    c.warm(ids[:6], 12)
    # phase two: 5 is no longer quoted, and the test deletes it
    for move in (60, -60):
        c.emit([c.quotes.bbo(ids[0], move)] + filler(c, 2))
        c.t += 500
        c.warm(ids[:5], 6)
    c.t = max(c.t, 30000)
    # phase three: the new instruments trade, and 5 reappears unknown
    c.open_all(ids[6:])
    c.warm(ids[:5] + ids[6:], 12)
    for move in (60, -60):
        c.emit([c.quotes.bbo(ids[6], move), c.quotes.bbo(ids[5], move)] + filler(c, 2))
        c.t += 500
        c.warm(ids[:5] + ids[6:], 6)
    return c


def case_tie_fcs_early():
    # the trigger is the frame's first message, so B's replayed copy reaches
    # it while the pairs still release what A's copy started
    return tie_fcs_rounds("tie_fcs_early", 120, True,
                          "line A's copy of every trigger packet fails FCS; the trigger is its first message")


# Frame sizes around the Ethernet maximum: 62 bytes of headers, packet header
# and FCS, 4 per VLAN tag or IP option word, and 32 per BBO message
LONG_LAYOUTS = [
    ("max", False, 4, 45),
    ("max", True, 4, 45),
    ("over", False, 5, 45),
    ("over", True, 5, 45),
    ("far", False, 0, 60),
    ("far", True, 2, 70),
]


def start_rounds(c, rounds):
    """One fresh pair per round, so that every round's trigger finds its pair
    flat, and one filler instrument; returns the IDs and the filler."""
    c.settings["gap_window"] = 600
    ids = paired_ids(c, rounds, extra=1)
    c.open_all(ids, skew=30)
    c.warm(ids, 12, skew=30)
    return ids, ids[-1]


def case_long_frames():
    c = Case("long_frames", 121)
    ids, filler_inst = start_rounds(c, len(LONG_LAYOUTS))
    for round_index, (size, vlan, opts, count) in enumerate(LONG_LAYOUTS):
        msgs = [c.quotes.noisy(filler_inst) for _ in range(2)]
        msgs += [c.quotes.bbo(ids[2 * round_index], 60)]
        msgs += [c.quotes.noisy(filler_inst) for _ in range(count - 3)]
        c.emit(msgs, skew=30, vlan=vlan, ip_opt_words=opts)
        c.t += 1500
        c.warm(ids, 12, skew=30)
    c.notes.append("trigger frames at the Ethernet maximum, one word over and far over, with and without a VLAN tag")
    return c


# Damage that turns a frame bad after its trigger has decided, one kind a round
ABORT_ROUNDS = [
    dict(a=dict(corrupt="trunc"), b=dict(corrupt="trunc"), skew=30),
    dict(a=dict(corrupt="udp_len"), b=dict(corrupt="udp_len"), skew=30),
    dict(a=dict(corrupt="count"), b=dict(corrupt="count"), skew=30),
    dict(a=dict(err=1), b=dict(corrupt="fcs"), skew=30),
    # B's copy is still arriving when A's fails, so it is replayed and then
    # withdrawn in turn
    dict(a=dict(corrupt="fcs"), b=dict(corrupt="tail"), skew=60),
]


def case_abort_causes():
    c = Case("abort_causes", 122)
    ids, filler_inst = start_rounds(c, len(ABORT_ROUNDS))
    for round_index, damage in enumerate(ABORT_ROUNDS):
        msgs = [c.quotes.bbo(ids[2 * round_index], 60)]
        msgs += [c.quotes.noisy(filler_inst) for _ in range(30)]
        c.emit(msgs, **damage)
        c.t += 1500
        c.warm(ids, 12, skew=30)
    c.notes.append("every trigger frame turns bad after its trigger: truncation, UDP length, message count, MAC error and FCS, withdrawn replay")
    return c


def case_replay_at_limit():
    """Each entry takes both legs exactly to their limit. Line A's copy of
    the trigger fails FCS and B's copy, captured in the same cycle, is
    replayed at once."""
    c = Case("replay_at_limit", 125)
    ids = make_ids(c, 3, limit=10)
    c.insts[2] = (2, ids[2], 100000)
    set_mids(c, ids)
    c.add_pair(0, 0, 1, qty_a=10)
    c.open_all(ids)
    c.warm(ids, 12)
    for round_index in range(3):
        move = 60 if round_index % 2 == 0 else -60
        msgs = [c.quotes.bbo(ids[0], move)] + [c.quotes.noisy(ids[2]) for _ in range(20)]
        c.emit(msgs, a=dict(corrupt="fcs"), b={}, skew=0)
        c.t += 400
        c.emit([c.quotes.bbo(ids[0], -move)])
        c.t += 400
        c.warm(ids, 6)
    c.notes.append("entries of 10 lots against limits of 10; line A's copy of every entry trigger fails FCS")
    return c


def case_release_wait(name="release_wait", seed=126, trade_filler=False, trades_after=False):
    """Both copies of a trigger packet turn bad while the test holds the
    order port, so the pair's second group ends bad while the first still
    waits for its outcome. A later trigger comes while the port is held."""
    c = Case(name, seed)
    # both copies of the bad packet are lost, so a short window lets the
    # next packet through soon; its expiry leaves every instrument stale
    c.settings["gap_window"] = 64
    ids = make_ids(c, 2)
    set_mids(c, ids)
    c.add_pair(0, 0, 1)
    c.open_all(ids, skew=30)
    c.warm(ids, 12, skew=30)
    for round_index in range(2):
        move = 60 if round_index % 2 == 0 else -60
        c.t += 1000
        # B's copy is still arriving when A's fails, so it is replayed and
        # then withdrawn in turn. The filler is heartbeats, which spare tags
        # and lookups, or a mix with trades and status messages.
        fill = filler(c, 30) if trade_filler else [uf.heartbeat() for _ in range(30)]
        c.emit([c.quotes.bbo(ids[0], move)] + fill,
               a=dict(corrupt="fcs"), b=dict(corrupt="tail"), skew=60)
        c.t += 600
        after = filler(c, 8) if trades_after else [uf.heartbeat()]
        c.emit([c.quotes.bbo(ids[1], 0), c.quotes.bbo(ids[0], 0)] + after, skew=30)
        c.t += 2500
        # the variance that the trigger raised decays before the next round
        c.warm(ids, 40, skew=30)
    c.notes.append("the test holds the order port from before each bad trigger packet until after the next trigger")
    return c


def case_release_wait_filler():
    """The release wait with trades and status messages as the filler."""
    return case_release_wait("release_wait_filler", 126, trade_filler=True)


# Seeds of the release wait with trades and status messages behind both
# triggers; each seed gives its own mix, so the withdrawn replay is cut at a
# different message kind
RELEASE_WAIT_TRADE_SEEDS = {"release_wait_trades_1": 301, "release_wait_trades_2": 302,
                            "release_wait_trades_3": 303, "release_wait_trades_4": 304}


def case_release_wait_trades(name):
    """The release wait with trades and status messages behind the bad
    trigger and behind the next one, from the seed of its name."""
    return case_release_wait(name, RELEASE_WAIT_TRADE_SEEDS[name], trade_filler=True,
                             trades_after=True)


def case_reports_early():
    """Five entries a frame, each on a pair of its own, and their exits."""
    c = Case("reports_early", 127)
    ids = paired_ids(c, 5)
    c.open_all(ids)
    c.warm(ids, 12)
    for round_index in range(4):
        move = 60 if round_index % 2 == 0 else -60
        c.emit([c.quotes.bbo(ids[2 * i], move) for i in range(5)] + filler(c, 4))
        c.t += 800
        c.emit([c.quotes.bbo(ids[2 * i], -move) for i in range(5)] + filler(c, 4))
        c.t += 800
        c.warm(ids, 8)
    # a last round of entries on three pairs only, so that some pairs end in
    # position and the others flat
    c.emit([c.quotes.bbo(ids[2 * i], 60) for i in range(3)] + filler(c, 4))
    c.t += 800
    c.warm(ids, 4)
    c.notes.append("the session engine reports on random groups of each burst from the cycle after its last beat")
    return c


def case_hold_long():
    """Line rate on 16 instruments in four pairs each, long enough for three
    holds of the order port of 8,192 cycles and more."""
    c = Case("hold_long", 128)
    ids = line_rate_setup(c, 16)
    c.open_all(ids, skew=24)
    line_rate_frames(c, ids, 80, moves=40)
    return c


MONITOR_ROUNDS = 6


def case_monitor():
    """One trigger a round with quiet time around it, so that the test can
    program the monitor between rounds. Each round's trigger instrument is
    leg a of two pairs of its own (lanes 1 and 2), so it finds them flat."""
    c = Case("monitor", 123)
    ids = make_ids(c, 3 * MONITOR_ROUNDS + 1)
    set_mids(c, ids)
    # the trigger's lane 0 stays empty, so that the lane in a cause is not 0
    for index in range(MONITOR_ROUNDS):
        for lane in (1, 2):
            c.add_pair(2 * index + lane - 1, 3 * index, 3 * index + lane, lanes=(lane, 0))
    filler_inst = ids[-1]
    c.open_all(ids, skew=20)
    c.warm(ids, 12, skew=20)
    for round_index in range(MONITOR_ROUNDS):
        c.t += 6000
        msgs = filler(c, 2) + [c.quotes.bbo(ids[3 * round_index], 60)] + filler(c, 20)
        c.emit(msgs, skew=20)
        c.t += 600
        c.warm([filler_inst], 2, skew=20)
    c.notes.append("rounds 6000 cycles apart; the test programs the monitor in the quiet time")
    return c


# Frame layouts of the rounds behind a bad frame: VLAN tag and IP option
# words, each of which still holds 45 BBO messages within the Ethernet maximum
BEHIND_BAD_LAYOUTS = [(False, 0), (True, 0), (False, 1), (True, 4)]


def case_behind_bad(name, seed, triggers, lanes, repeat):
    """Line A's copy of a packet decides on its last messages and fails FCS.
    The next frame on line A, at the minimum gap, carries the sequence that
    the arbiter still expects, which is the same one, and starts with the
    first trigger messages again, so the pairs that the bad frame end freed
    decide at once behind the take-back of the bad frame's reservations.
    Line B has no copy of the bad frame and its copy of the next one comes
    30 cycles after A's."""
    c = Case(name, seed)
    count = max(lanes, triggers)
    ids = make_ids(c, triggers + count + 1)
    set_mids(c, ids)
    trig = ids[:triggers]
    filler_inst = ids[-1]
    # trigger i is leg a of its pairs, with partners spread so that no
    # instrument is in more than four pairs
    pair = 0
    for index in range(triggers):
        for lane in range(lanes):
            c.add_pair(pair, index, triggers + (index + lane) % count)
            pair += 1
    c.open_all(ids, skew=30)
    c.warm(ids, 12, per_frame=40, skew=30)
    for round_index, (vlan, opts) in enumerate(BEHIND_BAD_LAYOUTS):
        move = 60 if round_index % 2 == 0 else -60
        layout = dict(vlan=vlan, ip_opt_words=opts)
        room = (uf.MAX_PAYLOAD_BYTES - 4 * opts - uf.PKT_HDR_BYTES) // 32
        # the book undoes the bad frame's quotes, so the cursor's mids do too
        mids = dict(c.quotes.mid)
        msgs = [c.quotes.noisy(filler_inst) for _ in range(room - triggers)]
        msgs += [c.quotes.bbo(inst, move) for inst in trig]
        c.quotes.mid = mids
        bad = c.packet(msgs, seq=c.next_seq)
        good = c.packet([c.quotes.bbo(inst, move) for inst in trig[:repeat]] +
                        [uf.heartbeat() for _ in range(4)])
        bad_words = c.frame_words(bad, vlan, opts)
        good_words = c.frame_words(good, vlan, opts)
        # the good frame's start cycle has passed when the bad frame ends,
        # so the driver starts it exactly IFG_WORDS_LR idle words later
        c.send(0, bad, c.t, corrupt="fcs", **layout)
        c.send(0, good, c.t, ifg=uf.IFG_WORDS_LR, **layout)
        c.send(1, good, c.t + bad_words + uf.IFG_WORDS_LR + 30, **layout)
        c.t += bad_words + good_words + 600
        # exits of the pairs that entered, then fresh quotes for the
        # instruments that the bad frame left stale
        c.emit([c.quotes.bbo(inst, -move) for inst in trig[:repeat]], skew=30)
        c.t += 600
        # the variance that the moves raised decays before the next round
        c.warm(ids, 24, per_frame=40, skew=30)
        c.t += 1200
    c.notes.append("a bad frame that passes %d groups, and the same sequence again on line A at the minimum gap"
                   % (triggers * lanes))
    return c


def case_behind_bad_1():
    return case_behind_bad("behind_bad_1", 129, 1, 1, 1)


def case_behind_bad_8():
    return case_behind_bad("behind_bad_8", 130, 2, 4, 2)


def case_behind_bad_max():
    # 45 BBO messages fill a frame at the Ethernet maximum, each in four pairs
    return case_behind_bad("behind_bad_max", 131, BBO_PER_MAX_FRAME, 4, 8)


# Two pairs on instrument slot 0, pair 0 on fan-out lane 0 and pair 1 on
# lane 1, so an update of slot 0 reaches pair 1 a cycle after pair 0. Each
# round both pairs enter on one trigger, and the test times their session
# reports against the round's exit trigger. The exit packet's first message
# is the trigger, so its ask price is field 5 of the packet's token stream.
PROBE_ROUNDS = 2


def case_probe(name, seed, send_exit):
    c = Case(name, seed)
    ids = make_ids(c, 4)
    set_mids(c, ids)
    c.add_pair(0, 0, 1)
    c.add_pair(1, 0, 2)
    filler_inst = ids[3]
    c.open_all(ids, skew=20)
    c.warm(ids, 12, skew=20)
    for round_index in range(PROBE_ROUNDS):
        move = 60 if round_index % 2 == 0 else -60
        entry = c.emit([c.quotes.bbo(ids[0], move)] + filler(c, 2), skew=20)
        c.settings["probe_entry_seq_%d" % round_index] = entry.seq
        c.t += 800
        send_exit(c, round_index, [c.quotes.bbo(ids[0], -move)], filler_inst)
        c.t += 800
        # pair 1 exits on the next quotes, and both pairs are flat again
        # before the next entry
        c.warm(ids, 8, skew=20)
        c.t += 1000
    return c


def exit_live(c, round_index, trigger, filler_inst):
    msgs = trigger + [c.quotes.noisy(filler_inst) for _ in range(3)]
    c.settings["probe_seq_%d" % round_index] = c.emit(msgs, skew=30).seq


def exit_caught_up(c, round_index, trigger, filler_inst):
    """Line A's copy fails FCS. Line B's copy starts 13 words before A's
    last word, so its header pulse comes in the cycle before A's verdict and
    its first field two cycles after it: the replay picks B's copy at once and
    then waits for every word as B's line writes it."""
    pkt = c.packet(trigger + [c.quotes.noisy(filler_inst) for _ in range(5)])
    words = c.frame_words(pkt)
    c.send(0, pkt, c.t, corrupt="fcs")
    c.send(1, pkt, c.t + words - 14)
    c.settings["probe_seq_%d" % round_index] = pkt.seq
    c.t += 2 * words + 40


def exit_slot_taken(c, round_index, trigger, filler_inst):
    """Line A's copy of a packet of eight BBOs fails FCS and line B's copy,
    in the same cycles, is replayed: its start leaves 2 cycles after A's
    verdict v and its 64 words and end one a cycle, so the forwarder is idle
    again in v + 67. Line A's copy of the next packet is captured during the
    replay, and line B's copy presents its header in that idle cycle, in
    which the test has a COMMIT take the output slot."""
    first = c.packet([c.quotes.noisy(filler_inst) for _ in range(8)])
    second = c.packet(trigger + [c.quotes.noisy(filler_inst) for _ in range(3)])
    words = c.frame_words(first)
    c.send(0, first, c.t, corrupt="fcs")
    c.send(1, first, c.t)
    c.send(0, second, c.t + words + 10)
    c.send(1, second, c.t + words + 54)
    c.settings["probe_before_seq_%d" % round_index] = first.seq
    c.settings["probe_seq_%d" % round_index] = second.seq
    c.t += 3 * words + 100


def case_report_edge():
    return case_probe("report_edge", 132, exit_live)


def case_replay_caught_up():
    return case_probe("replay_caught_up", 133, exit_caught_up)


def case_replay_slot_taken():
    return case_probe("replay_slot_taken", 134, exit_slot_taken)



# One pair, whose entries the session engine refuses on both legs, so that
# each round's entry leaves it in COOLDOWN. The test places each round's
# trigger packet against the scan visit that ends that cooldown, so the
# trigger's first message must be the pair's entry signal and the packets
# after it must not trigger the pair again before the next round.
EDGE_ROUNDS = 3
EDGE_PAIR = 37
EDGE_COOLDOWN = 300


def case_cooldown_edge():
    c = Case("cooldown_edge", 135)
    ids = make_ids(c, 3)
    set_mids(c, ids)
    c.add_pair(EDGE_PAIR, 0, 1, cooldown=EDGE_COOLDOWN)
    c.settings["edge_pair"] = EDGE_PAIR
    c.settings["edge_cooldown"] = EDGE_COOLDOWN
    filler_inst = ids[2]
    c.open_all(ids, skew=20)
    c.warm(ids, 12, skew=20)
    for round_index in range(EDGE_ROUNDS):
        move = 60 if round_index % 2 == 0 else -60
        entry = c.emit([c.quotes.bbo(ids[0], move)] + filler(c, 2), skew=20)
        c.settings["edge_entry_seq_%d" % round_index] = entry.seq
        c.t += 600
        msgs = [c.quotes.bbo(ids[0], move)] + [c.quotes.noisy(filler_inst) for _ in range(3)]
        c.settings["edge_seq_%d" % round_index] = c.emit(msgs, skew=30).seq
        c.t += 400
        c.emit([c.quotes.bbo(ids[0], -2 * move)], skew=20)
        c.warm(ids, 24, skew=20)
        c.t += 1000
    return c


# ---------------------------------------------------------------------------
# Baskets
# ---------------------------------------------------------------------------

def case_basket_entry_exit():
    """Two baskets, one of them a butterfly, and a pair. Each round moves one
    leg of an entry and moves it back; the session engine fills every leg in
    the orders that the test queues."""
    c = Case("basket_entry_exit", 140)
    ids = make_ids(c, 8)
    set_mids(c, ids)
    c.add_basket(0, 0, 1, 2, beta_c=2048)
    # mid_a - 2 mid_b + mid_c
    c.add_basket(1, 3, 4, 5, beta=8192, beta_c=-4096)
    c.add_pair(2, 6, 7)
    c.open_all(ids, skew=20)
    c.warm(ids, 12, skew=20)
    for round_index, (inst, move) in enumerate([(0, 60), (3, 60), (2, 120), (5, -120), (6, 60),
                                                (0, -60), (3, -60), (2, -120)]):
        msgs = filler(c, 2) + [c.quotes.bbo(ids[inst], move)] + filler(c, 2)
        c.emit(msgs, skew=20, **c.next_layout())
        c.t += 500
        c.warm(ids, 2, skew=20)
        c.emit([c.quotes.bbo(ids[inst], -move)] + filler(c, 1), skew=20)
        c.t += 500
        c.warm(ids, 10, skew=20)
    return c


def case_basket_leg_c_reject():
    """A basket whose leg c is refused or filled short, so that it is left
    legged and exits what it holds, and a pair beside it."""
    c = Case("basket_leg_c_reject", 141)
    c.settings["kill_on_legged"] = 0
    ids = make_ids(c, 5)
    set_mids(c, ids)
    c.add_basket(0, 0, 1, 2, beta_c=4096, qty_a=10, hedge_tol=2)
    c.add_pair(1, 3, 4, qty_a=12, hedge_tol=2)
    c.open_all(ids)
    c.warm(ids, 12)
    for round_index in range(6):
        move = 60 if round_index % 2 == 0 else -60
        c.emit([c.quotes.bbo(ids[0], move), c.quotes.bbo(ids[3], move)])
        c.t += 600
        c.warm(ids, 2)
        c.emit([c.quotes.bbo(ids[0], -move), c.quotes.bbo(ids[3], -move)])
        c.t += 600
        c.warm(ids, 14)
    return c


def case_basket_stale_c():
    """Instrument 0 is leg a of basket 0 (leg c on 2), of pair 1 and of
    basket 2 (legs b and c on 3 and 4). Leg c of basket 0 loses a side, then
    crosses, then halts, before each trigger on instrument 0. Last, a gap
    expiry leaves every leg stale."""
    c = Case("basket_stale_c", 142)
    c.settings["gap_window"] = 600
    ids = make_ids(c, 5)
    set_mids(c, ids)
    c.add_basket(0, 0, 1, 2)
    c.add_pair(1, 0, 3)
    c.add_basket(2, 0, 3, 4, beta=2048, beta_c=2048)
    c.open_all(ids)
    c.warm(ids, 12)
    q2 = c.quotes.mid[ids[2]]
    spoil = [[uf.bbo(ids[2], 0, 100, q2 - 1, q2 + 1)],
             [uf.bbo(ids[2], 100, 100, q2 + 3, q2 - 3)],
             [uf.status(ids[2], uf.STATE_HALTED)]]
    for round_index, msgs in enumerate(spoil):
        move = 60 if round_index % 2 == 0 else -60
        c.emit(msgs)
        c.emit([c.quotes.bbo(ids[0], move)] + filler(c, 2))
        c.t += 400
        c.emit([c.quotes.bbo(ids[0], -move)])
        c.t += 400
        c.warm([ids[0], ids[1], ids[3], ids[4]], 6)
        # fresh quotes and an open leg c bring basket 0 back
        c.emit([uf.status(ids[2], uf.STATE_OPEN)])
        c.warm(ids, 12)
        c.emit([c.quotes.bbo(ids[0], -move)])
        c.t += 400
        c.emit([c.quotes.bbo(ids[0], move)])
        c.t += 400
        c.warm(ids, 12)
    # a packet lost on both lines: the window expires and every instrument
    # is stale, so a trigger that refreshes instrument 0 alone trades nothing
    c.emit([c.quotes.noisy(ids[2])], a=False, b=False)
    c.emit([c.quotes.bbo(ids[0], 0)] + filler(c, 2))
    c.t += 1500
    c.settings["gap_trigger_seq"] = c.emit([c.quotes.bbo(ids[0], 60)] + filler(c, 2)).seq
    c.t += 400
    c.emit([c.quotes.bbo(ids[0], -60)])
    c.t += 400
    c.warm(ids, 12)
    c.emit([c.quotes.bbo(ids[0], 60)])
    c.t += 400
    c.emit([c.quotes.bbo(ids[0], -60)])
    c.t += 400
    c.warm(ids, 4)
    return c


def case_basket_same_inst():
    """Basket 0 has legs a and c on instrument 0, basket 1 legs b and c on
    instrument 2; each such instrument has one fan-out entry for the basket."""
    c = Case("basket_same_inst", 143)
    ids = make_ids(c, 5)
    set_mids(c, ids)
    c.add_basket(0, 0, 1, 0, beta_c=2048)
    c.add_basket(1, 3, 2, 2, beta=2048, beta_c=2048)
    c.add_pair(2, 4, 1)
    c.open_all(ids)
    c.warm(ids, 12)
    for round_index, (inst, move) in enumerate([(0, 120), (3, 60), (2, 120), (0, -120),
                                                (3, -60), (2, -120)]):
        c.emit(filler(c, 1) + [c.quotes.bbo(ids[inst], move)] + filler(c, 2))
        c.t += 500
        c.warm(ids, 2)
        c.emit([c.quotes.bbo(ids[inst], -move)])
        c.t += 500
        c.warm(ids, 10)
    return c


def case_basket_bad_frame():
    """Basket and pair entries early in a long frame whose line A copy fails
    FCS, with line B's copy 400 cycles later; then a packet with a MAC error
    on A and a corrupt payload on B, and a frame that fails FCS on both lines
    after its baskets decided late in it."""
    c = Case("basket_bad_frame", 144)
    ids = make_ids(c, 9)
    set_mids(c, ids)
    c.add_basket(0, 0, 1, 2, beta_c=2048)
    c.add_basket(1, 3, 4, 5, beta_c=-2048)
    c.add_pair(2, 6, 7)
    triggers = [0, 3, 6]
    filler_inst = ids[8]
    c.settings["gap_window"] = 1500
    c.open_all(ids, skew=400)
    c.warm(ids[:8], 12, skew=400)
    msgs = [c.quotes.bbo(ids[i], 60) for i in triggers]
    msgs += [c.quotes.noisy(filler_inst) for _ in range(30)]
    c.emit(msgs, a=dict(corrupt="fcs"), skew=400)
    c.t += 800
    c.emit([c.quotes.bbo(ids[i], -60) for i in triggers], skew=400)
    c.t += 600
    c.warm(ids[:8], 10, skew=400)
    msgs = [c.quotes.bbo(ids[i], 60) for i in triggers] + filler(c, 20)
    c.emit(msgs, a=dict(err=1), b=dict(corrupt="payload"), skew=400)
    c.t += 3000
    c.warm(ids[:8], 12, skew=400)
    mids = dict(c.quotes.mid)
    msgs = [c.quotes.noisy(filler_inst) for _ in range(30)]
    msgs += [c.quotes.bbo(ids[i], -60) for i in triggers]
    c.quotes.mid = mids
    c.emit(msgs, a=dict(corrupt="fcs"), b=dict(corrupt="tail"), skew=60)
    c.t += 3000
    c.warm(ids[:8], 12, skew=400)
    return c


def case_basket_limits():
    """Instrument 0 is leg a of baskets 0 and 1, which share leg c on
    instrument 5, and of pairs 2 and 3. Each entry trigger makes the four
    decisions of one burst. Instrument 5's limit admits one basket's leg c.
    In the second phase the test raises that limit and lowers the gross
    limit so that it admits only some of the four."""
    c = Case("basket_limits", 145)
    ids = make_ids(c, 6)
    set_mids(c, ids)
    c.insts[5] = (5, ids[5], 15)
    c.add_basket(0, 0, 1, 5, beta_c=4096, qty_a=10)
    c.add_basket(1, 0, 2, 5, beta_c=4096, qty_a=10)
    c.add_pair(2, 0, 3, qty_a=10)
    c.add_pair(3, 0, 4, qty_a=10)
    c.open_all(ids)
    c.warm(ids, 12)
    for phase in range(2):
        for move in (60, -60, -60, 60):
            c.emit([c.quotes.bbo(ids[0], move)] + filler(c, 2))
            c.t += 500
            c.warm(ids, 20)
        if phase == 0:
            c.t += 3000
            c.settings["phase_two_at"] = c.t
            c.t += 3000
            c.warm(ids, 8)
    c.settings["phase_two_limit"] = 1000
    c.settings["phase_two_gross"] = 65
    return c


def case_basket_commit_pending():
    """Basket 0 enters with quantities 100, 200 and 100. Its reports are held
    while the test commits new quantities or a new hedge tolerance, and the
    test then fills the legs it holds."""
    c = Case("basket_commit_pending", 146)
    c.settings["kill_on_legged"] = 0
    ids = make_ids(c, 4)
    set_mids(c, ids)
    c.add_basket(0, 0, 1, 2, beta=8192, beta_c=4096, qty_a=100, hedge_tol=4)
    c.open_all(ids)
    c.warm(ids, 12)
    for round_index in range(3):
        move = 60 if round_index % 2 == 0 else -60
        c.emit([c.quotes.bbo(ids[0], move)] + filler(c, 2))
        c.t += 3000
        c.warm(ids, 2)
        c.emit([c.quotes.bbo(ids[0], -move)] + filler(c, 2))
        c.t += 1500
        c.warm(ids, 16)
    c.notes.append("the test holds each entry's reports, commits, then fills the entry itself")
    return c


def case_basket_struct_commit():
    """Pair 0 (instruments 0 and 1) trades while instrument 2 trades in pair
    1. The test drains pair 0 in the quiet time and commits leg c on
    instrument 2 so that the commit is done just before the next frame, which
    quotes every leg of the new basket."""
    c = Case("basket_struct_commit", 147)
    ids = make_ids(c, 4)
    set_mids(c, ids)
    c.add_basket(0, 0, 1, 2, beta_c=2048, on=0)
    c.add_pair(1, 2, 3)
    c.open_all(ids)
    c.warm(ids, 12)
    for inst, move in ((0, 60), (2, 60), (0, -60), (2, -60)):
        c.emit([c.quotes.bbo(ids[inst], move)] + filler(c, 2))
        c.t += 500
        c.emit([c.quotes.bbo(ids[inst], -move)])
        c.t += 500
        # leg c's mid wanders, so a sample with an old mid of it would show
        c.quotes.set(ids[2], c.quotes.mid[ids[2]] + 40)
        c.warm(ids, 8)
    c.t += 4000
    every_leg = c.emit([c.quotes.noisy(ids[i]) for i in (0, 1, 2, 0, 1, 2)])
    c.settings["struct_seq"] = every_leg.seq
    c.warm(ids, 12)
    for inst, move in ((0, 60), (2, -120), (0, -60), (2, 120)):
        c.emit([c.quotes.bbo(ids[inst], move)] + filler(c, 2))
        c.t += 500
        c.emit([c.quotes.bbo(ids[inst], -move)])
        c.t += 500
        c.warm(ids, 8)
    return c


def leg_sets(c, count_inst, baskets, pairs):
    """Entries on slots 0 to count_inst - 1, each slot a leg of exactly four:
    baskets first, then pairs, the legs of each entry on distinct slots."""
    assert 3 * baskets + 2 * pairs == 4 * count_inst
    slots = [s for s in range(count_inst) for _ in range(4)]
    while True:
        c.rng.shuffle(slots)
        sizes = [3] * baskets + [2] * pairs
        groups, at = [], 0
        for size in sizes:
            groups.append(slots[at:at + size])
            at += size
        if all(len(set(g)) == len(g) for g in groups):
            return groups


def basket_rate_setup(c, count_inst, baskets, pairs, weighted=lambda entry: None):
    """Entries on shared legs. weighted gives an entry's WEIGHTED bit, or None
    for an entry whose capture lists no such bit."""
    ids = make_ids(c, count_inst)
    set_mids(c, ids, step=10)
    for entry, legs in enumerate(leg_sets(c, count_inst, baskets, pairs)):
        if len(legs) == 3:
            beta_c = c.rng.choice([-4096, -2048, 2048, 4096])
            c.add_basket(entry, legs[0], legs[1], legs[2], beta_c=beta_c, theta_in=64,
                         warm_len=16, weighted=weighted(entry))
        else:
            c.add_pair(entry, legs[0], legs[1], theta_in=64, warm_len=16,
                       weighted=weighted(entry))
    return ids


def case_basket_line_rate():
    c = Case("basket_line_rate", 148)
    # 96 instruments, each a leg of four of 128 baskets
    ids = basket_rate_setup(c, 96, 128, 0)
    c.open_all(ids, skew=24)
    line_rate_frames(c, ids, 60)
    return c


def case_commit_random_baskets():
    c = Case("commit_random_baskets", 149)
    # 36 instruments, each a leg of four entries: 24 baskets and 36 pairs
    ids = basket_rate_setup(c, 36, 24, 36)
    c.open_all(ids)
    line_rate_frames(c, ids, 1330, skew=0)
    return c


def case_basket_kill():
    """kill_mid_burst with baskets as entries 1, 3 and 4 of the five, so the
    last group of each trigger frame is a basket's."""
    c = Case("basket_kill", 151)
    ids = make_ids(c, 13)
    set_mids(c, ids)
    leg_c = {1: 10, 3: 11, 4: 12}
    for entry in range(5):
        if entry in leg_c:
            c.add_basket(entry, 2 * entry, 2 * entry + 1, leg_c[entry], beta_c=2048)
        else:
            c.add_pair(entry, 2 * entry, 2 * entry + 1)
    c.open_all(ids)
    c.warm(ids, 12)
    msgs = [c.quotes.bbo(ids[2 * i], 60) for i in range(5)] + filler(c, 40)
    c.emit(msgs)
    c.t += 2500
    c.emit([c.quotes.bbo(ids[2 * i], -60) for i in range(5)])
    c.warm(ids, 12)
    msgs = [c.quotes.bbo(ids[2 * i], -60) for i in range(5)] + filler(c, 40)
    c.emit(msgs)
    c.t += 2500
    c.emit([c.quotes.bbo(ids[2 * i], 60) for i in range(5)])
    c.warm(ids, 12)
    # triggers ten messages apart, so that kill after the first group's
    # first beat finds the later decisions still to come
    msgs = []
    for i in range(5):
        msgs += [c.quotes.bbo(ids[2 * i], 60)] + filler(c, 9)
    c.settings["spread_seq"] = c.emit(msgs).seq
    c.t += 2500
    c.warm(ids, 4)
    return c


def case_basket_reports_early():
    """reports_early with entries 1 and 3 baskets, leg c on their own
    instruments."""
    c = Case("basket_reports_early", 152)
    ids = make_ids(c, 12)
    set_mids(c, ids)
    leg_c = {1: 10, 3: 11}
    for entry in range(5):
        if entry in leg_c:
            c.add_basket(entry, 2 * entry, 2 * entry + 1, leg_c[entry], beta_c=-2048)
        else:
            c.add_pair(entry, 2 * entry, 2 * entry + 1)
    c.open_all(ids)
    c.warm(ids, 12)
    for round_index in range(4):
        move = 60 if round_index % 2 == 0 else -60
        c.emit([c.quotes.bbo(ids[2 * i], move) for i in range(5)] + filler(c, 4))
        c.t += 800
        c.emit([c.quotes.bbo(ids[2 * i], -move) for i in range(5)] + filler(c, 4))
        c.t += 800
        c.warm(ids, 8)
    c.emit([c.quotes.bbo(ids[2 * i], 60) for i in range(3)] + filler(c, 4))
    c.t += 800
    c.warm(ids, 4)
    c.notes.append("the session engine reports on random groups of each burst from the cycle after its last beat")
    return c

def case_basket_backlog():
    """Eight instruments are leg a of four baskets each, and one frame moves
    all eight in consecutive messages, so 32 basket decisions arrive in 64
    cycles, more than risk's three cycles and the port's three beats a
    basket can take. Legs b and c are sixteen other instruments, each a leg
    of four baskets."""
    c = Case("basket_backlog", 153)
    ids = make_ids(c, 24)
    set_mids(c, ids, step=20)
    for trigger in range(8):
        for lane in range(4):
            entry = 4 * trigger + lane
            c.add_basket(entry, trigger, 8 + entry % 16, 8 + (entry + 5) % 16, beta_c=2048)
    c.open_all(ids)
    c.warm(ids, 12, per_frame=24)
    for round_index in range(2):
        move = 60 if round_index % 2 == 0 else -60
        c.emit(filler(c, 2) + [c.quotes.bbo(ids[i], move) for i in range(8)] + filler(c, 4))
        c.t += 1500
        c.emit([c.quotes.bbo(ids[i], -move) for i in range(8)] + filler(c, 2))
        c.t += 1500
        c.warm(ids, 16, per_frame=24)
    return c

# Report burst: instruments 0 to 2 are leg a of the ten pairs and two baskets
# whose reports come back to back, 3 to 14 their legs b and 15 and 16 the
# baskets' legs c. Instruments 17 to 24 are leg a of four busy baskets each,
# on legs b and c 25 to 40 as in basket_backlog.
BURST_X = 3
BURST_BUSY = 8
BURST_ROUNDS = 2


def case_report_burst():
    """One frame enters the twelve report entries, whose reports the session
    engine sends back to back from 40 cycles after the burst. The next frame
    moves the eight busy triggers, two a message, from about when the queue
    to risk is full, so that 32 basket decisions hold risk's write port
    while the later reports wait for room. Every third message quotes a leg
    a of the report entries at its old mid, an exit signal for each entry
    whose group has ended."""
    c = Case("report_burst", 156)
    ids = make_ids(c, 41)
    set_mids(c, ids, step=20)
    for x in range(BURST_X):
        for lane in range(4):
            entry = 4 * x + lane
            if entry >= 10:
                c.add_basket(entry, x, 3 + entry, 15 + entry - 10, beta_c=2048, lanes=(lane, 0, 0))
            else:
                c.add_pair(entry, x, 3 + entry, lanes=(lane, 0))
    for trigger in range(BURST_BUSY):
        for lane in range(4):
            entry = 4 * trigger + lane
            c.add_basket(12 + entry, 17 + trigger, 25 + entry % 16, 25 + (entry + 5) % 16,
                         beta_c=2048)
    c.settings["report_latency"] = 40
    c.open_all(ids)
    c.warm(ids, 12, per_frame=24)
    x_ids = ids[:BURST_X]
    busy = ids[17:17 + BURST_BUSY]
    for round_index in range(BURST_ROUNDS):
        move = 60 if round_index % 2 == 0 else -60
        c.emit([c.quotes.bbo(i, move) for i in x_ids] + filler(c, 2))
        # two busy triggers, then a leg a of the report entries, moved back
        # the first time and quoted at that mid again later
        order = [x_ids[1], x_ids[2], x_ids[0]]
        back = set()
        msgs = []
        for n in range(BURST_BUSY // 2 + 9):
            if 2 * n < BURST_BUSY:
                msgs += [c.quotes.bbo(i, move) for i in busy[2 * n:2 * n + 2]]
            x = order[n % BURST_X]
            msgs.append(c.quotes.bbo(x, 0 if x in back else -move))
            back.add(x)
        c.emit(msgs)
        c.t += 1500
        c.emit([c.quotes.bbo(i, -move) for i in busy] + filler(c, 2))
        c.t += 1500
        c.warm(ids, 16, per_frame=24)
    return c

BUILD_EDGE_ROUNDS = 6


def case_build_queue_edge():
    """Three instruments are leg a of four pairs each, and a frame moves the
    three in consecutive messages, so twelve decisions reach the builder two
    cycles apart while the test holds the order port."""
    c = Case("build_queue_edge", 154)
    ids = make_ids(c, 11)
    set_mids(c, ids)
    for trigger in range(3):
        for lane in range(4):
            entry = 4 * trigger + lane
            c.add_pair(entry, trigger, 3 + entry % 8)
    c.open_all(ids)
    c.warm(ids, 12, per_frame=22)
    for round_index in range(BUILD_EDGE_ROUNDS):
        move = 60 if round_index % 2 == 0 else -60
        c.settings["edge_seq_%d" % round_index] = c.emit(
            [c.quotes.bbo(ids[i], move) for i in range(3)] + filler(c, 4)).seq
        c.t += 1500
        c.emit([c.quotes.bbo(ids[i], -move) for i in range(3)] + filler(c, 2))
        c.t += 1500
        c.warm(ids, 10, per_frame=22)
    return c


RISK_TOKEN_ROUNDS = 4


def case_risk_queue_tokens():
    """basket_backlog without the filler behind the triggers, so that the
    test can write a commit while risk's input queue is at its limit."""
    c = Case("risk_queue_tokens", 155)
    ids = make_ids(c, 24)
    set_mids(c, ids, step=20)
    for trigger in range(8):
        for lane in range(4):
            entry = 4 * trigger + lane
            c.add_basket(entry, trigger, 8 + entry % 16, 8 + (entry + 5) % 16, beta_c=2048)
    c.open_all(ids)
    c.warm(ids, 12, per_frame=24)
    for round_index in range(RISK_TOKEN_ROUNDS):
        move = 60 if round_index % 2 == 0 else -60
        for half, sign in enumerate((1, -1)):
            c.settings["token_seq_%d" % (2 * round_index + half)] = c.emit(
                filler(c, 2) + [c.quotes.bbo(ids[i], sign * move) for i in range(8)]
                + filler(c, 4)).seq
            c.t += 1500
        c.warm(ids, 16, per_frame=24)
    return c


# Entries open on instrument 0 in each latency sample, by fan-out lane:
# lanes 0 and 2 are pairs and lanes 1 and 3 baskets. The last three sets
# make more than eight beats.
MIXED_SETS = [(0,), (1,), (2,), (3,), (0, 1), (1, 3), (0, 1, 2), (0, 1, 3), (1, 2, 3),
              (0, 1, 2, 3)]


def case_latency_mixed():
    """Instrument 0 is leg a of pairs on lanes 0 and 2 and of baskets on
    lanes 1 and 3, and the status of their other legs picks the entries that
    may decide. Instrument 9 is leg a of four baskets; in the last rounds its
    trigger comes right before one on instrument 0, so twelve beats are
    ahead of that message's first group."""
    c = Case("latency_mixed", 150)
    ids = make_ids(c, 18)
    set_mids(c, ids)
    x, filler_inst, w = 0, 7, 9
    # legs b on 1 to 4 by lane, and the baskets' legs c on 5 and 6
    c.add_pair(0, x, 1, lanes=(0, 0))
    c.add_basket(1, x, 2, 5, beta_c=2048, lanes=(1, 0, 0))
    c.add_pair(2, x, 3, lanes=(2, 0))
    c.add_basket(3, x, 4, 6, beta_c=-2048, lanes=(3, 0, 0))
    for lane in range(4):
        c.add_basket(4 + lane, w, 10 + lane, 14 + lane, beta_c=2048, lanes=(lane, 0, 0))
    quoted = [i for i in range(18) if i != filler_inst and i != 8]
    c.open_all(ids)
    c.warm([ids[i] for i in quoted], 12)
    sample = 0
    for vlan, opts in [(False, 0), (True, 10)]:
        for open_set in MIXED_SETS:
            for position in ("first", "middle", "last"):
                c.emit([uf.status(ids[1 + j], uf.STATE_OPEN if j in open_set else uf.STATE_HALTED)
                        for j in range(4)])
                move = 60 if sample % 2 == 0 else -60
                sample += 1
                trigger = c.quotes.bbo(ids[x], move)
                msgs = place_trigger(c, trigger, position, ids[filler_inst], opts)
                c.emit(msgs, vlan=vlan, ip_opt_words=opts)
                c.t += 300
                c.emit([c.quotes.bbo(ids[x], -move)], vlan=vlan, ip_opt_words=opts)
                c.t += 300
                c.warm([ids[i] for i in quoted if i < 7], 8)
    # four baskets on instrument 9, then a pair on instrument 0 in the next message
    for vlan, opts in [(False, 0), (True, 0), (False, 1), (True, 10)]:
        c.emit([uf.status(ids[1 + j], uf.STATE_OPEN if j == 0 else uf.STATE_HALTED)
                for j in range(4)])
        move = 60 if sample % 2 == 0 else -60
        sample += 1
        msgs = [c.quotes.noisy(ids[filler_inst]) for _ in range(4)]
        msgs += [c.quotes.bbo(ids[w], move), c.quotes.bbo(ids[x], move)] + filler(c, 3)
        c.emit(msgs, vlan=vlan, ip_opt_words=opts)
        c.t += 400
        c.emit([c.quotes.bbo(ids[w], -move), c.quotes.bbo(ids[x], -move)], vlan=vlan,
               ip_opt_words=opts)
        c.t += 400
        c.warm([ids[i] for i in quoted], 8)
    return c


# ---------------------------------------------------------------------------
# Weighted mids
# ---------------------------------------------------------------------------

# Book shapes that reach every branch of the weight: extremes of 32 bits,
# sums below 2^12, lopsided books that saturate, equal sides
BOOK_EDGES = [(0xFFFFFFFF, 0xFFFFFFFF), (0xFFFFFFFF, 1), (1, 0xFFFFFFFF), (1048574, 1),
              (1, 1048574), (1, 1), (255, 1), (4095, 4096), (4096, 4095), (1, 2), (2047, 1)]


def book_sizes(rng):
    shape = rng.randrange(8)
    if shape == 0:
        return rng.choice(BOOK_EDGES)
    if shape == 1:
        return rng.randrange(1, 5), rng.randrange(1, 1 << 20)
    if shape == 2:
        return rng.randrange(1, 1 << 20), rng.randrange(1, 5)
    if shape == 3:
        return rng.randrange(1, 1 << 32), rng.randrange(1, 1 << 32)
    if shape == 4:
        size = rng.randrange(1, 1 << 16)
        return size, size
    if shape == 5:
        return rng.randrange(1, 1 << 12), rng.randrange(1, 1 << 12)
    return rng.randrange(1, 1001), rng.randrange(1, 1001)


def weighted_bbo(c, inst, move=0, spreads=(1, 1, 1, 2, 2, 3)):
    """A BBO whose quantities and bid and ask distances from the mid are
    drawn afresh, so that the weighted mid moves with every message."""
    bid_qty, ask_qty = book_sizes(c.rng)
    return c.quotes.sized(inst, bid_qty, ask_qty, move, c.rng.choice(spreads),
                          c.rng.choice(spreads))


def warm_weighted(c, ids, rounds, per_frame=8, **kw):
    msgs = [weighted_bbo(c, inst) for _ in range(rounds) for inst in ids]
    while msgs:
        c.emit(msgs[:per_frame], **dict(c.next_layout(), **kw))
        msgs = msgs[per_frame:]


def weighted_rate_frames(c, ids, frames, skew=24, moves=25):
    for frame_index in range(frames):
        msgs = []
        for _ in range(BBO_PER_MAX_FRAME):
            inst = ids[c.rng.randrange(len(ids))]
            move = c.rng.choice([-40, 40]) if c.rng.randrange(moves) == 0 else 0
            msgs.append(weighted_bbo(c, inst, move))
        msgs.append(uf.status(ids[frame_index % len(ids)], uf.STATE_OPEN))
        c.emit(msgs, skew=skew, pace=uf.PACE_LINE_RATE)


def weighted_moves(c, ids, moves):
    """Each instrument moves and then moves back, between filler and rounds
    of weighted BBOs."""
    for inst, move in moves:
        msgs = filler(c, 2) + [weighted_bbo(c, ids[inst], move)] + filler(c, 2)
        c.emit(msgs, skew=20, **c.next_layout())
        c.t += 500
        warm_weighted(c, ids, 2, skew=20)
        c.emit([weighted_bbo(c, ids[inst], -move)] + filler(c, 1), skew=20)
        c.t += 500
        warm_weighted(c, ids, 10, skew=20)


def case_weighted_pair():
    """Weighted pairs 0 and 1 and plain pair 2. Every BBO draws its quantities
    and spread afresh, and the risk band of two ticks refuses the orders of
    spreads above four ticks, which some trigger quotes have."""
    c = Case("weighted_pair", 160)
    ids = make_ids(c, 6)
    set_mids(c, ids)
    c.settings["band"] = 2
    c.add_pair(0, 0, 1, weighted=1)
    c.add_pair(1, 2, 3, beta=-4096, weighted=1)
    c.add_pair(2, 4, 5, weighted=0)
    c.open_all(ids, skew=20)
    warm_weighted(c, ids, 12, skew=20)
    weighted_moves(c, ids, [(0, 60), (2, 60), (4, 60), (1, -60), (5, -60), (0, -60), (3, 60),
                            (4, -60), (2, -60)])
    return c


def case_weighted_basket():
    """Weighted baskets 0 and 1 (a butterfly), plain basket 2 and a weighted
    pair, with quantities and spreads that move every message."""
    c = Case("weighted_basket", 161)
    ids = make_ids(c, 11)
    set_mids(c, ids)
    c.add_basket(0, 0, 1, 2, beta_c=2048, weighted=1)
    c.add_basket(1, 3, 4, 5, beta=8192, beta_c=-4096, weighted=1)
    c.add_basket(2, 6, 7, 8, beta_c=2048, weighted=0)
    c.add_pair(3, 9, 10, weighted=1)
    c.open_all(ids, skew=20)
    warm_weighted(c, ids, 12, skew=20)
    weighted_moves(c, ids, [(0, 60), (3, 60), (2, 120), (6, 60), (5, -120), (9, 60), (0, -60),
                            (3, -60)])
    return c


def case_weighted_shared_leg():
    """Instrument 0 is leg a of plain pair 0, weighted pair 1, weighted
    basket 2 and plain basket 3, one fan-out lane each. In the odd rounds the
    trigger quotes bid at the old mid and ask two moves above it with a
    lopsided book, so that its weighted mid moves about twice as far as its
    plain mid."""
    c = Case("weighted_shared_leg", 162)
    ids = make_ids(c, 7)
    set_mids(c, ids)
    c.add_pair(0, 0, 1, lanes=(0, 0), weighted=0)
    c.add_pair(1, 0, 2, lanes=(1, 0), weighted=1)
    c.add_basket(2, 0, 3, 4, beta_c=2048, lanes=(2, 0, 0), weighted=1)
    c.add_basket(3, 0, 5, 6, beta_c=-2048, lanes=(3, 0, 0), weighted=0)
    c.open_all(ids)
    warm_weighted(c, ids, 12)
    for round_index in range(8):
        move = 60 if round_index % 4 < 2 else -60
        if round_index % 2 == 0:
            trigger = weighted_bbo(c, ids[0], move)
        else:
            base = c.quotes.mid[ids[0]]
            c.quotes.set(ids[0], base + move // 2)
            if move > 0:
                trigger = uf.bbo(ids[0], 1 << 24, 1, base, base + move, c.rng.randrange(1 << 40))
            else:
                trigger = uf.bbo(ids[0], 1, 1 << 24, base + move, base, c.rng.randrange(1 << 40))
        c.emit(filler(c, 1) + [trigger] + filler(c, 2))
        c.t += 500
        warm_weighted(c, ids[1:], 2)
        c.emit([weighted_bbo(c, ids[0], -(c.quotes.mid[ids[0]] - 10000))])
        c.t += 500
        warm_weighted(c, ids, 10)
    return c


def case_weighted_change():
    """Pair 0 (instruments 0 and 1) is plain and pair 1 (2 and 3) weighted,
    and both trade. In a quiet time the test drains pair 0 and pair 2 (4 and
    5, weighted) and commits WEIGHTED set on pair 0 and clear on pair 2 just
    before a frame that quotes every leg. The test also changes pair 1's
    WEIGHTED while it holds a position, and that commit must be refused."""
    c = Case("weighted_change", 163)
    ids = make_ids(c, 6)
    set_mids(c, ids)
    c.add_pair(0, 0, 1, weighted=0)
    c.add_pair(1, 2, 3, weighted=1)
    c.add_pair(2, 4, 5, weighted=1)
    c.open_all(ids)
    warm_weighted(c, ids, 12)

    def round_trips(moves, hold):
        for inst, move in moves:
            c.emit([weighted_bbo(c, ids[inst], move)] + filler(c, 2))
            c.t += hold
            c.emit([weighted_bbo(c, ids[inst], -move)])
            c.t += 500
            warm_weighted(c, ids, 8)

    round_trips(((0, 60), (2, 60), (4, 60), (0, -60), (2, -60)), 800)
    c.t += 6000
    every_leg = c.emit([weighted_bbo(c, ids[i]) for i in (0, 1, 2, 3, 4, 5, 0, 1, 4, 5)])
    c.settings["struct_seq"] = every_leg.seq
    warm_weighted(c, ids, 12)
    round_trips(((0, 60), (4, -60), (0, -60), (4, 60), (2, 60)), 500)
    return c


def case_weighted_bad_frame():
    """Weighted pair 0, weighted basket 1 and plain pair 2. A frame whose line
    A copy fails FCS, with line B's copy 400 cycles later, first quotes legs
    b and c with wide spreads and lopsided books and then moves every leg a;
    later triggers move leg a alone, so their spreads read the stored mids
    of legs b and c. Then a packet with a MAC error on A and a corrupt
    payload on B, and a frame that fails FCS on both lines."""
    c = Case("weighted_bad_frame", 164)
    ids = make_ids(c, 9)
    set_mids(c, ids)
    c.add_pair(0, 0, 1, weighted=1)
    c.add_basket(1, 2, 3, 4, beta_c=2048, weighted=1)
    c.add_pair(2, 5, 6, weighted=0)
    triggers = [0, 2, 5]
    filler_inst = ids[8]
    c.settings["gap_window"] = 1500
    c.open_all(ids, skew=400)
    warm_weighted(c, ids[:8], 12, skew=400)
    for _ in range(2):
        # weighted mids near the ask of legs b and near the bid of leg c,
        # which leave the basket's spread where it was
        msgs = [c.quotes.sized(ids[i], 1 << 28, 3, 0, 10, 10) for i in (1, 3, 6)]
        msgs.append(c.quotes.sized(ids[4], 3, 1 << 28, 0, 20, 20))
        msgs += [weighted_bbo(c, ids[i], 60) for i in triggers]
        msgs += [c.quotes.noisy(filler_inst) for _ in range(30)]
        c.emit(msgs, a=dict(corrupt="fcs"), skew=400)
        c.t += 800
        for i in triggers:
            c.emit([weighted_bbo(c, ids[i], -60)], skew=400)
            c.t += 400
        c.emit([weighted_bbo(c, ids[i], 60) for i in triggers], skew=400)
        c.t += 800
        c.emit([weighted_bbo(c, ids[i], -60) for i in triggers], skew=400)
        c.t += 600
        warm_weighted(c, ids[:8], 10, skew=400)
    msgs = [weighted_bbo(c, ids[i], 60) for i in triggers] + filler(c, 20)
    c.emit(msgs, a=dict(err=1), b=dict(corrupt="payload"), skew=400)
    c.t += 3000
    warm_weighted(c, ids[:8], 12, skew=400)
    mids = dict(c.quotes.mid)
    msgs = [c.quotes.noisy(filler_inst) for _ in range(30)]
    msgs += [weighted_bbo(c, ids[i], -60) for i in triggers]
    c.quotes.mid = mids
    c.emit(msgs, a=dict(corrupt="fcs"), b=dict(corrupt="tail"), skew=60)
    c.t += 3000
    warm_weighted(c, ids[:8], 12, skew=400)
    return c


def case_weighted_line_rate():
    c = Case("weighted_line_rate", 165)
    # 64 instruments, each a leg of four of 32 baskets and 80 pairs, all weighted
    ids = basket_rate_setup(c, 64, 32, 80, lambda entry: 1)
    c.open_all(ids, skew=24)
    weighted_rate_frames(c, ids, 40)
    return c


def case_commit_random_weighted():
    c = Case("commit_random_weighted", 166)
    # 36 instruments, each a leg of four of 24 baskets and 36 pairs, every
    # other entry weighted
    ids = basket_rate_setup(c, 36, 24, 36, lambda entry: entry % 2)
    c.open_all(ids)
    weighted_rate_frames(c, ids, 1330, skew=0)
    return c


def basket_then_pair(c, ids, w, x, filler_inst, quoted, move, vlan, opts):
    """Four baskets on instrument w decide in the message right before one on
    x, and both move back. Returns the basket message's packet and index."""
    msgs = [c.quotes.noisy(ids[filler_inst]) for _ in range(4)]
    trigger = weighted_bbo(c, ids[w], move)
    msgs += [trigger, weighted_bbo(c, ids[x], move)] + filler(c, 3)
    packet = c.emit(msgs, vlan=vlan, ip_opt_words=opts)
    c.t += 400
    c.emit([weighted_bbo(c, ids[w], -move), weighted_bbo(c, ids[x], -move)], vlan=vlan,
           ip_opt_words=opts)
    c.t += 400
    warm_weighted(c, [ids[i] for i in quoted], 8)
    return packet.seq, packet.msgs.index(trigger)


def name_triggers(c, triggers):
    c.settings["triggers"] = len(triggers)
    for index, (seq, msg_idx) in enumerate(triggers):
        c.settings["trigger_seq_%d" % index] = seq
        c.settings["trigger_msg_%d" % index] = msg_idx


def case_latency_weighted():
    """latency_mixed with every entry weighted, in fewer rounds. Each trigger
    message is named in the settings, so that the test can time a commit
    onto its decisive byte."""
    c = Case("latency_weighted", 167)
    ids = make_ids(c, 18)
    set_mids(c, ids)
    x, filler_inst, w = 0, 7, 9
    c.add_pair(0, x, 1, lanes=(0, 0), weighted=1)
    c.add_basket(1, x, 2, 5, beta_c=2048, lanes=(1, 0, 0), weighted=1)
    c.add_pair(2, x, 3, lanes=(2, 0), weighted=1)
    c.add_basket(3, x, 4, 6, beta_c=-2048, lanes=(3, 0, 0), weighted=1)
    for lane in range(4):
        c.add_basket(4 + lane, w, 10 + lane, 14 + lane, beta_c=2048, lanes=(lane, 0, 0),
                     weighted=1)
    quoted = [i for i in range(18) if i != filler_inst and i != 8]
    c.open_all(ids)
    warm_weighted(c, [ids[i] for i in quoted], 12)
    sample = 0
    triggers = []

    def note_trigger(packet, trigger):
        triggers.append((packet.seq, packet.msgs.index(trigger)))

    for open_set in MIXED_SETS[:6]:
        for position in ("first", "middle", "last"):
            c.emit([uf.status(ids[1 + j], uf.STATE_OPEN if j in open_set else uf.STATE_HALTED)
                    for j in range(4)])
            move = 60 if sample % 2 == 0 else -60
            sample += 1
            trigger = weighted_bbo(c, ids[x], move)
            msgs = place_trigger(c, trigger, position, ids[filler_inst])
            note_trigger(c.emit(msgs), trigger)
            c.t += 300
            c.emit([weighted_bbo(c, ids[x], -move)])
            c.t += 300
            warm_weighted(c, [ids[i] for i in quoted if i < 7], 8)
    c.settings["mixed_triggers"] = len(triggers)
    # four baskets on instrument 9, then a pair on instrument 0 in the next message
    for vlan, opts in [(False, 0), (True, 10)]:
        c.emit([uf.status(ids[1 + j], uf.STATE_OPEN if j == 0 else uf.STATE_HALTED)
                for j in range(4)])
        move = 60 if sample % 2 == 0 else -60
        sample += 1
        triggers.append(basket_then_pair(c, ids, w, x, filler_inst, quoted, move, vlan, opts))
    name_triggers(c, triggers)
    return c


# Ends of the BBO's price and quantity fields and of the hedge ratios
PRICE_MIN = -(1 << 31)
PRICE_MAX = (1 << 31) - 1
QTY_MAX = (1 << 32) - 1
RATIO_MIN = -(1 << 15)
RATIO_MAX = (1 << 15) - 1
# Books that saturate the weight at +1 and -1, and books at the quantities' ends
BOOK_UP = (1048574, 1)
BOOK_DOWN = (1, 1048574)
EXTREME_BOOKS = [BOOK_UP, BOOK_DOWN, (QTY_MAX, QTY_MAX), (1, QTY_MAX), (QTY_MAX, 1), (1, 1),
                 (QTY_MAX, QTY_MAX - 1), (1, 2)]
# Under a band of 2^31 - 1 ticks only a quote across the whole range is refused
BAND_BELOW_RANGE = (1 << 31) - 1
BAND_WHOLE_RANGE = 1 << 31


def edge_quote(c, level, shift=0):
    """Bid and ask of one level: one to three ticks below the top of the range
    or above its bottom, shift ticks further in, or across the whole range,
    or the whole range less a tick."""
    width = c.rng.randrange(1, 4)
    if level == "top":
        return PRICE_MAX - shift - width, PRICE_MAX - shift
    if level == "bottom":
        return PRICE_MIN + shift, PRICE_MIN + shift + width
    if level == "range":
        return PRICE_MIN, PRICE_MAX
    return c.rng.choice([(PRICE_MIN + 1, PRICE_MAX), (PRICE_MIN, PRICE_MAX - 1)])


def case_weighted_extremes():
    """Instruments 0 to 2 are the legs of a weighted pair and basket with
    ratios of -8.0 and of a plain pair and basket like them, instruments 3 to
    5 the same with ratios of 8.0 - 2^-12 (leg c of the baskets at -8.0), and
    instrument 6 every leg of two weighted baskets and a plain one. k is 2 or
    16. Every BBO quotes at the top or the bottom of the price range, or
    across it, with books at the ends of the weight. Round trips of 64 ticks
    near the top let the entries trade, and the entries at k = 16 hold the
    position they take on a move across the range, because their deviation
    then stays saturated. Under the first band the quotes
    across the whole range are refused and those a tick narrower pass, and
    under the second every quote passes."""
    c = Case("weighted_extremes", 168)
    ids = make_ids(c, 7)
    x, y, z, u, v, t, w = range(7)
    # quotes up to three ticks wide move a basket's spread by up to 51 ticks
    # at the top of the range, so the seed's deviation is 128 half ticks
    seed = dict(seed_var=1 << 22)
    c.settings["band"] = BAND_BELOW_RANGE
    c.settings["phase_two_band"] = BAND_WHOLE_RANGE
    c.add_pair(0, x, y, beta=RATIO_MIN, k=2, weighted=1, **seed)
    c.add_basket(1, x, y, z, beta=RATIO_MIN, beta_c=RATIO_MIN, k=16, weighted=1, **seed)
    c.add_pair(2, x, y, beta=RATIO_MIN, k=2, weighted=0, **seed)
    c.add_basket(3, x, y, z, beta=RATIO_MIN, beta_c=RATIO_MIN, k=16, weighted=0, **seed)
    c.add_pair(4, u, v, beta=RATIO_MAX, k=16, weighted=1, **seed)
    # thresholds of 255 (almost 16 deviations), whose products with a
    # saturated variance reach the top of their 62 bits
    c.add_basket(5, u, v, t, beta=RATIO_MAX, beta_c=RATIO_MIN, k=2, theta_in=255, theta_out=255,
                 weighted=1, **seed)
    c.add_pair(6, u, v, beta=RATIO_MAX, k=16, weighted=0, **seed)
    c.add_basket(7, u, v, t, beta=RATIO_MAX, beta_c=RATIO_MIN, k=2, theta_in=255, theta_out=255,
                 weighted=0, **seed)
    c.add_basket(8, w, w, w, beta=RATIO_MIN, beta_c=RATIO_MIN, k=2, weighted=1, **seed)
    c.add_basket(9, w, w, w, beta=RATIO_MIN, beta_c=RATIO_MIN, k=2, weighted=0, **seed)
    c.add_basket(10, w, w, w, beta=RATIO_MAX, beta_c=RATIO_MAX, k=16, weighted=1, **seed)
    level = {inst: "top" for inst in range(7)}
    shift = {inst: 0 for inst in range(7)}

    def bbo(inst, book=None):
        bid_qty, ask_qty = book if book else c.rng.choice(EXTREME_BOOKS)
        bid, ask = edge_quote(c, level[inst], shift[inst])
        return uf.bbo(ids[inst], bid_qty, ask_qty, bid, ask, c.rng.randrange(1 << 40))

    def rounds(count, book=None):
        for _ in range(count):
            c.emit([bbo(inst, book) for inst in range(7)], **c.next_layout())

    def move_all(to, book=None):
        for inst in range(7):
            level[inst] = to
        c.emit(filler(c, 1) + [bbo(inst, book) for inst in range(7)])
        c.t += 500
        rounds(2, book)

    def round_trips(insts, move):
        for inst in insts:
            shift[inst] = move
            c.emit(filler(c, 2) + [bbo(inst)] + filler(c, 2))
            c.t += 500
            rounds(2)
            shift[inst] = 0
            c.emit([bbo(inst)] + filler(c, 1))
            c.t += 500
            rounds(8)

    def mark(name, first):
        c.settings[name + "_first_seq"] = first
        c.settings[name + "_last_seq"] = c.next_seq - 1

    def whole_range(name):
        # the weight swings the weighted mids from end to end
        first = c.next_seq
        move_all("range", BOOK_UP)
        move_all("range", BOOK_DOWN)
        rounds(3)
        mark(name, first)

    c.open_all(ids)
    rounds(12)
    rounds(2, BOOK_UP)
    round_trips((x, u, w, y, v, t, z), 64)

    # refused across the whole range, passed a tick narrower
    c.t += 2000
    whole_range("range_one")
    first = c.next_seq
    move_all("narrow", BOOK_UP)
    rounds(3)
    mark("range_one_narrow", first)

    # the entries at k = 2 settle at the top, then move to the bottom
    move_all("top")
    rounds(80)
    move_all("bottom", BOOK_DOWN)
    rounds(80)
    round_trips((x, w, t), 64)

    # every quote passes under the second band
    c.t += 3000
    c.settings["phase_two_at"] = c.t
    c.t += 3000
    whole_range("range_two")
    move_all("top")
    rounds(10)
    return c


def case_latency_skid_long():
    """Four baskets on instrument 9 decide in the message right before one
    on instrument 0, whose open entry is a plain pair in even rounds and a
    weighted pair in odd ones. The basket messages are named in the
    settings, so that the test can time a commit ahead of each."""
    c = Case("latency_skid_long", 169)
    ids = make_ids(c, 18)
    set_mids(c, ids)
    x, filler_inst, w = 0, 7, 9
    c.add_pair(0, x, 1, lanes=(0, 0), weighted=0)
    c.add_pair(1, x, 3, lanes=(2, 0), weighted=1)
    for lane in range(4):
        c.add_basket(2 + lane, w, 10 + lane, 14 + lane, beta_c=2048, lanes=(lane, 0, 0),
                     weighted=lane % 2)
    quoted = [i for i in range(18) if i != filler_inst and i != 8]
    c.open_all(ids)
    warm_weighted(c, [ids[i] for i in quoted], 12)
    triggers = []
    for vlan, opts in [(False, 0), (True, 0), (False, 1), (True, 10)]:
        for open_leg in (1, 3):
            c.emit([uf.status(ids[leg], uf.STATE_OPEN if leg == open_leg else uf.STATE_HALTED)
                    for leg in (1, 3)])
            move = 60 if len(triggers) % 2 == 0 else -60
            triggers.append(basket_then_pair(c, ids, w, x, filler_inst, quoted, move, vlan,
                                             opts))
    name_triggers(c, triggers)
    return c


# Instrument-table churn: every slot holds an instrument, and the test
# replaces the instrument of one random slot at a time, each replacement in
# a window of its own. Slots below CHURN_FIXED are never replaced.
CHURN_FIXED = 16
CHURN_START = 2000
CHURN_PERIOD = 400
CHURN_STEPS = 1500
CHURN_FRAME_GAP = 500
# Cycles around a frame's start in which its lookups can fall
CHURN_BEFORE = 50
CHURN_AFTER = 200


def case_lookup_churn(seed=7):
    """1,024 instruments on slots 0 to 1,023, then CHURN_STEPS replacements.
    Each frame quotes instruments that no replacement touches from shortly
    before the frame to after its last lookup, as the table stands then."""
    c = Case("lookup_churn", seed)
    ids = [c.add_inst(slot) for slot in range(uf.NUM_INSTRUMENTS)]
    used = set(ids)
    steps = []
    for _ in range(CHURN_STEPS):
        slot = c.rng.randrange(CHURN_FIXED, uf.NUM_INSTRUMENTS)
        inst = c.rng.randrange(1, 1 << 32)
        while inst in used:
            inst = c.rng.randrange(1, 1 << 32)
        used.add(inst)
        steps.append((slot, inst))
    c.replacements = steps
    c.settings["churn_start"] = CHURN_START
    c.settings["churn_period"] = CHURN_PERIOD

    # table as it stands before each step
    table = list(ids)
    before = []
    for slot, inst in steps:
        before.append(list(table))
        table[slot] = inst
    end = CHURN_START + CHURN_STEPS * CHURN_PERIOD
    c.t = CHURN_START
    while c.t + CHURN_AFTER < end:
        first = max(0, (c.t - CHURN_BEFORE - CHURN_START) // CHURN_PERIOD)
        last = (c.t + CHURN_AFTER - CHURN_START) // CHURN_PERIOD
        busy = {steps[step][0] for step in range(first, last + 1)}
        slots = [slot for slot in range(uf.NUM_INSTRUMENTS) if slot not in busy]
        picked = [c.rng.randrange(CHURN_FIXED)] + c.rng.sample(slots, 5)
        at = c.t
        c.emit([c.quotes.noisy(before[first][slot]) for slot in picked])
        c.t = at + CHURN_FRAME_GAP
    c.notes.append("1,024 instruments, %d replacements one every %d cycles" % (CHURN_STEPS, CHURN_PERIOD))
    return c


def case_bad_end_ask(name, seed, form):
    """Instrument X in four entries on lanes 0 to 3, leg b of entry k on Y_k.
    Line A's copy of the trigger packet holds a status message and a BBO on
    X, and ends with the word that completes the BBO's ask price. The status
    message opens Y_3 (pair), leg c of basket 3 (basket) or X itself, halted
    before (status). Line B's good copy comes 400 cycles later."""
    c = Case(name, seed)
    ids = make_ids(c, 6)
    set_mids(c, ids)
    x = ids[0]
    pairs_on(c, 0, [1, 2, 3], 0)
    if form == "basket":
        c.add_basket(3, 0, 4, 5, beta_c=2048)
        opened = ids[5]
    else:
        c.add_pair(3, 0, 4)
        opened = ids[4]
    c.open_all(ids, skew=400)
    c.warm(ids, 12, skew=400)
    if form == "status":
        c.emit([uf.status(x, uf.STATE_HALTED)], skew=400)
        opened = x
    c.t += 200
    for round_index, move in enumerate((60, -60)):
        msgs = [uf.status(opened, uf.STATE_OPEN), c.quotes.bbo(x, move)]
        packet = c.emit(msgs, a=dict(cut_after_ask=1), skew=400)
        c.settings["trigger_seq_%d" % round_index] = packet.seq
        c.t += 800
        c.warm(ids, 12, skew=400)
        c.t += 200
    return c


def case_exit_limits():
    """Pairs 0 and 1 share leg a on X (limit 10) and face opposite ways, so
    that pair 0's exit would carry X to 20. Pairs 2 and 3 do the same on X2
    against the gross limit of 60, with pair 4 entering in between to take
    gross to the limit, and pair 4's exit then closes at the limit."""
    c = Case("exit_limits", 171)
    ids = make_ids(c, 8)
    c.insts[0] = (0, ids[0], 10)
    set_mids(c, ids)
    c.settings["gross_limit"] = 60
    c.add_pair(0, 0, 1, qty_a=10)
    c.add_pair(1, 0, 2, qty_a=20)
    c.add_pair(2, 3, 4, qty_a=10)
    c.add_pair(3, 3, 5, qty_a=20)
    c.add_pair(4, 6, 7, qty_a=10)
    c.open_all(ids)
    c.warm(ids, 12)
    y, z = ids[1], ids[2]
    y2, z2, w = ids[4], ids[5], ids[7]
    # each move updates one pair only
    steps = [(y, -60), (z, 60), (y, 60), (z, -60), (y, 0),
             (y2, -60), (z2, 60), (w, -60), (y2, 60), (w, 60), (z2, -60), (y2, 0)]
    for inst, move in steps:
        c.emit([c.quotes.bbo(inst, move)] + filler(c, 1))
        c.t += 500
    return c


def case_wide_limits():
    """Limits of 0xFFFF_FFFF on every instrument and as the gross limit. The
    test reloads positions at the marks: X to 2^31 - 6 before the traffic,
    X to -2^31 at reload_2_at, and X, Y and U to 2^31 - 1, -2^31 and 100 at
    reload_3_at. Pair 0 (X and Y) enters long after the first and the second
    and exits after the second and the third, pair 1 (V and W) enters after
    the third."""
    c = Case("wide_limits", 172)
    ids = make_ids(c, 5, limit=0xFFFF_FFFF)
    set_mids(c, ids)
    c.settings["gross_limit"] = 0xFFFF_FFFF
    c.add_pair(0, 0, 1, qty_a=10)
    c.add_pair(1, 2, 3, qty_a=10)
    c.open_all(ids)
    c.warm(ids[:4], 12)
    y, w = ids[1], ids[3]

    def step(inst, move):
        c.emit([c.quotes.bbo(inst, move)] + filler(c, 1))
        c.t += 500

    # the quotes settle again after each reload, so that the next move
    # makes an entry once more
    def mark(name):
        c.t += 2000
        c.settings[name] = c.t
        c.t += 2000
        c.warm(ids[:4], 12)

    step(y, 60)
    step(y, -60)
    mark("reload_2_at")
    step(y, 60)
    step(y, -60)
    mark("reload_3_at")
    step(w, -60)
    step(w, 60)
    step(y, 0)
    return c


def add_reject_sets(c):
    """Pairs 0 to 3 with leg a on instrument 0, refused by size on lanes 0 to
    2 (RISK_MAX_QTY 20), pairs 4 to 7 on instrument 5, refused by their pair
    buckets, and baskets 8 to 11 on instrument 10, refused by size. The
    entry on lane 3 of each set passes."""
    c.settings["max_qty"] = 20
    for lane in range(4):
        last = lane == 3
        c.add_pair(lane, 0, 1 + lane, qty_a=10 if last else 30)
        c.add_pair(4 + lane, 5, 6 + lane, qty_a=10, rate=0 if last else 1, burst=0)
        c.add_basket(8 + lane, 10, 11 + 2 * lane, 12 + 2 * lane, qty_a=10 if last else 30)


def case_reject_early_start():
    """Three sets of four entries, each with leg a on its own instrument X on
    lanes 0 to 3 and the other legs on instruments of their own. In every
    set the entries on lanes 0 to 2 are rejected, and the one on lane 3,
    which risk sees last, sends the message's first order: pairs 0 to 3 by
    size (RISK_MAX_QTY 20), pairs 4 to 7 by their pair buckets, which refuse
    every entry, and baskets 8 to 11 by size."""
    c = Case("reject_early_start", 173)
    ids = make_ids(c, 19)
    set_mids(c, ids)
    add_reject_sets(c)
    c.open_all(ids)
    c.warm(ids, 12)
    triggers = [ids[0], ids[5], ids[10]]
    for round_index in range(4):
        move = 60 if round_index % 2 == 0 else -60
        for layout_index, trigger in enumerate(triggers):
            vlan, opts = [(False, 0), (True, 0), (False, 1), (True, 10)][(round_index + layout_index) % 4]
            c.emit([c.quotes.bbo(trigger, move)] + filler(c, 2), vlan=vlan, ip_opt_words=opts)
            c.t += 400
        c.warm(ids, 8)
    return c


BUSY_HOLDERS = 6
BUSY_HOLD_QTY = 5000
BUSY_TRIGGERS = 40
BUSY_PERIOD = 9


def case_reject_engine_busy():
    """Entries 0 to 5 hold orders of 5,000 lots open, which the test fills a
    lot at a time around every trigger. Each trigger is one BBO on the X of
    one of four sets, in a frame of its own, and makes four entries on lanes
    0 to 3 of X, of which risk refuses the first three. The sets take turns:
    pairs refused by their buckets (rate 1, burst 0), baskets refused by
    size, pairs refused by size and baskets refused by their buckets."""
    c = Case("reject_engine_busy", 174)
    ids = make_ids(c, 2 * BUSY_HOLDERS + 2 * 5 + 2 * 9)
    set_mids(c, ids)
    c.settings["max_qty"] = BUSY_HOLD_QTY
    c.settings["holders"] = BUSY_HOLDERS
    for pair in range(BUSY_HOLDERS):
        c.add_pair(pair, 2 * pair, 2 * pair + 1, qty_a=BUSY_HOLD_QTY)

    sets = []
    slot = 2 * BUSY_HOLDERS
    pair = BUSY_HOLDERS
    for basket, by_bucket in ((False, True), (True, False), (False, False), (True, True)):
        first = slot
        slot += 1
        for lane in range(4):
            refused = lane < 3
            qty = BUSY_HOLD_QTY + 1000 if refused and not by_bucket else 10
            rate = 1 if refused and by_bucket else 0
            if basket:
                c.add_basket(pair, first, slot, slot + 1, qty_a=qty, rate=rate, burst=0)
                slot += 2
            else:
                c.add_pair(pair, first, slot, qty_a=qty, rate=rate, burst=0)
                slot += 1
            pair += 1
        sets.append(ids[first:slot])
    assert slot == len(ids)

    c.open_all(ids)
    c.warm(ids, 12)
    c.emit([c.quotes.bbo(ids[2 * p], 60) for p in range(BUSY_HOLDERS)])
    c.t += 400

    # Every phase of the fill pattern comes at least four times. A set's
    # next trigger needs about 64 samples of its entries in between, or the
    # variance left by the last move keeps the entries from firing.
    phases = list(range(BUSY_PERIOD)) * (BUSY_TRIGGERS // BUSY_PERIOD)
    phases += c.rng.sample(range(BUSY_PERIOD), BUSY_TRIGGERS % BUSY_PERIOD)
    c.rng.shuffle(phases)
    layouts = [(False, 0), (True, 0), (False, 1), (True, 10)]
    for n in range(BUSY_TRIGGERS):
        round_index = n // len(sets)
        entries = sets[n % len(sets)]
        vlan, opts = layouts[(n + round_index) % len(layouts)]
        move = 60 if round_index % 2 == 0 else -60
        c.t += 250
        packet = c.emit([c.quotes.bbo(entries[0], move)], vlan=vlan, ip_opt_words=opts)
        c.settings["trigger_seq_%d" % n] = packet.seq
        c.settings["fill_phase_%d" % n] = phases[n]
        c.t += 450
        c.warm(entries, 32, per_frame=16)
    c.settings["triggers"] = BUSY_TRIGGERS
    return c


ENGINE_ROUNDS = 24
ENGINE_SETTLE = 64


def case_reject_engine_apb():
    """The entries of reject_early_start, one trigger a set in each round,
    while the test keeps risk's update engine busy with position reads and
    reloads around every trigger. Between rounds only the three X
    instruments are quoted, 64 samples each, which lets every set's
    variance settle, so that each trigger makes all four entries fire and
    the entry on lane 3 has exited again. Slots 19 and 20 are in no entry
    and take the reloads. The quiet slots are the other legs of the entries
    that risk always rejects, so their positions stay at zero."""
    c = Case("reject_engine_apb", 174)
    ids = make_ids(c, 21)
    set_mids(c, ids)
    add_reject_sets(c)
    quiet = [1, 2, 3, 6, 7, 8] + [11 + lane for lane in range(6)]
    for index, slot in enumerate(quiet):
        c.settings["quiet_slot_%d" % index] = slot
    c.settings["quiet_slots"] = len(quiet)
    c.settings["spare_slot_0"] = 19
    c.settings["spare_slot_1"] = 20
    c.open_all(ids)
    c.warm(ids, 12)
    triggers = [ids[0], ids[5], ids[10]]
    count = 0
    for round_index in range(ENGINE_ROUNDS):
        move = 60 if round_index % 2 == 0 else -60
        for set_index, trigger in enumerate(triggers):
            vlan, opts = [(False, 0), (True, 0), (False, 1), (True, 10)][(round_index + set_index) % 4]
            c.t += 200
            packet = c.emit([c.quotes.bbo(trigger, move)] + filler(c, 2), vlan=vlan, ip_opt_words=opts)
            c.settings["trigger_seq_%d" % count] = packet.seq
            count += 1
            c.t += 400
        c.warm(triggers, ENGINE_SETTLE, per_frame=16)
    c.settings["triggers"] = count
    return c


CASES = {
    "main_path": case_main_path,
    "tie_fcs": case_tie_fcs,
    "skew_loss": case_skew_loss,
    "loss_both": case_loss_both,
    "multi_trigger": case_multi_trigger,
    "fcs_after_start": case_fcs_after_start,
    "stale_leg": case_stale_leg,
    "four_pairs_limit": case_four_pairs_limit,
    "reports": case_reports,
    "kill_mid_burst": case_kill_mid_burst,
    "backpressure": case_backpressure,
    "line_rate": case_line_rate,
    "commit_decisive": case_commit_decisive,
    "commit_random": case_commit_random,
    "reset_traffic": case_reset_traffic,
    "reset_after": case_reset_after,
    "latency": case_latency,
    "drain_commit": case_drain_commit,
    "table_updates": case_table_updates,
    "tie_fcs_early": case_tie_fcs_early,
    "long_frames": case_long_frames,
    "abort_causes": case_abort_causes,
    "monitor": case_monitor,
    "log_overflow": case_log_overflow,
    "replay_at_limit": case_replay_at_limit,
    "release_wait": case_release_wait,
    "release_wait_filler": case_release_wait_filler,
    "reports_early": case_reports_early,
    "hold_long": case_hold_long,
    "behind_bad_1": case_behind_bad_1,
    "behind_bad_8": case_behind_bad_8,
    "behind_bad_max": case_behind_bad_max,
    "report_edge": case_report_edge,
    "replay_caught_up": case_replay_caught_up,
    "replay_slot_taken": case_replay_slot_taken,
    "cooldown_edge": case_cooldown_edge,
    "basket_entry_exit": case_basket_entry_exit,
    "basket_leg_c_reject": case_basket_leg_c_reject,
    "basket_stale_c": case_basket_stale_c,
    "basket_same_inst": case_basket_same_inst,
    "basket_bad_frame": case_basket_bad_frame,
    "basket_limits": case_basket_limits,
    "basket_commit_pending": case_basket_commit_pending,
    "basket_struct_commit": case_basket_struct_commit,
    "basket_line_rate": case_basket_line_rate,
    "commit_random_baskets": case_commit_random_baskets,
    "latency_mixed": case_latency_mixed,
    "basket_kill": case_basket_kill,
    "basket_reports_early": case_basket_reports_early,
    "basket_backlog": case_basket_backlog,
    "build_queue_edge": case_build_queue_edge,
    "risk_queue_tokens": case_risk_queue_tokens,
    "report_burst": case_report_burst,
    "weighted_pair": case_weighted_pair,
    "weighted_basket": case_weighted_basket,
    "weighted_shared_leg": case_weighted_shared_leg,
    "weighted_change": case_weighted_change,
    "weighted_bad_frame": case_weighted_bad_frame,
    "weighted_line_rate": case_weighted_line_rate,
    "commit_random_weighted": case_commit_random_weighted,
    "latency_weighted": case_latency_weighted,
    "weighted_extremes": case_weighted_extremes,
    "latency_skid_long": case_latency_skid_long,
    "lookup_churn": case_lookup_churn,
    "bad_end_ask_pair": functools.partial(case_bad_end_ask, "bad_end_ask_pair", 171, "pair"),
    "bad_end_ask_basket": functools.partial(case_bad_end_ask, "bad_end_ask_basket", 172, "basket"),
    "bad_end_ask_status": functools.partial(case_bad_end_ask, "bad_end_ask_status", 173, "status"),
    "exit_limits": case_exit_limits,
    "wide_limits": case_wide_limits,
    "reject_early_start": case_reject_early_start,
    "reject_engine_busy": case_reject_engine_busy,
    "reject_engine_apb": case_reject_engine_apb,
}


CASES.update({name: functools.partial(case_release_wait_trades, name)
              for name in RELEASE_WAIT_TRADE_SEEDS})


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("cases", nargs="*")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    for name in args.cases or sorted(CASES):
        case = CASES[name]()
        case.write(os.path.join(args.out, name + ".stim"))


if __name__ == "__main__":
    main()

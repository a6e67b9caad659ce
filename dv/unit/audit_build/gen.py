#!/usr/bin/env python3
"""Write cases.hex for the log record builder: stage timestamps and the deltas
that the interface specification gives for them (Decision log, Timestamps)."""
import argparse
import pathlib
import random

SEED = 11
TS_MASK = (1 << 64) - 1
DELTA_SAT = 0xFFFE
DELTA_NONE = 0xFFFF
WALK_VALUE = TS_MASK
# Stages 1 to 10 come from the history, stage 11 (verdict) is the outcome cycle
HIST_STAGES = 10
VERDICT = 11
WORDS_PER_CASE = 24
RANDOM_CASES = 400


def delta(stage_ts, base, outcome_ts, reached_ok=True):
    """The record's delta of one stage, by the specification's rule."""
    if not reached_ok or not base <= stage_ts <= outcome_ts:
        return DELTA_NONE
    return min(stage_ts - base, DELTA_SAT)


def make_case(base, outcome_ts, stages, risk):
    """One case: stage timestamps 1 to 10 and the eleven expected deltas."""
    assert len(stages) == HIST_STAGES
    assert base <= outcome_ts < TS_MASK
    expected = [delta(ts, base, outcome_ts) for ts in stages]
    expected.append(delta(outcome_ts, base, outcome_ts, reached_ok=not risk))
    return {"risk": risk, "base": base, "out": outcome_ts, "stages": stages, "expected": expected}


def edge_cases():
    cases = []

    # Offsets from the ingress around the saturation point, with the outcome
    # far enough out to leave all of them inside the window
    def around(base, offsets, outcome_offset, risk=False):
        stages = [(base + off) & TS_MASK for off in offsets]
        cases.append(make_case(base, base + outcome_offset, stages, risk))

    near_sat = [0, 1, 0xFFFD, 0xFFFE, 0xFFFF, 0x10000, 0x10001, 0x1FFFD, 0x1FFFE, 1 << 32]
    # Low part far from a carry
    around(0x0000_0000_0100_0000, near_sat, 1 << 40)
    # Low part just below a part boundary, so most deltas carry into the high parts
    around(0x0000_0012_0034_FFF0, near_sat, 1 << 40)
    # Carries that run through two and three parts
    around(0x0000_00AB_FFFF_FFF8, near_sat, 1 << 40)
    around(0x0001_FFFF_FFFF_FFFF, near_sat, 1 << 40)
    around(0x7FFF_FFFF_FFFF_0001, near_sat, 1 << 40)
    # Ingress part 0 all ones and a stage part 0 of zero, the borrow case
    # with the high parts one apart
    around(0x0000_0000_0005_FFFF, [1, 2, 0xFFFE, 0xFFFF, 0x10000, 0x10001, 0x8000, 0x7FFF, 0, 3], 0x20000)
    # Same high parts but a low part that is smaller: before the ingress
    base = 0x0000_0042_1234_5678
    below = [base - 1, base - 0x10000, base - (1 << 32), 0, base & ~0xFFFF, base - 0xFFFF,
             (base - 0x1_0000_0001) & TS_MASK, base - 0x0001_0000_0000_0000 & TS_MASK, base, base + 1]
    cases.append(make_case(base, base + 100, [b & TS_MASK for b in below], False))
    # Stages after the outcome, including a high part above with a lower low part
    base = 0x0000_0003_0000_1000
    out = base + 0x2_0000
    after = [out, out + 1, out + 0xFFFF, out + 0x1_0000 - 5, out + (1 << 32) - 0x3_0000, out - 1,
             out + (1 << 48), WALK_VALUE, out + 0x1_0000, base]
    cases.append(make_case(base, out, after, False))
    # The same stages with a risk reject, whose verdict is never reached
    cases.append(make_case(base, out, after, True))
    # Stages never reached after reset hold all ones
    base = 0x0000_0000_0000_0010
    cases.append(make_case(base, base + 30, [WALK_VALUE] * HIST_STAGES, False))
    cases.append(make_case(base, base + 30, [WALK_VALUE] * HIST_STAGES, True))
    # Ingress at zero, delta 0 everywhere, and the outcome at the ingress
    cases.append(make_case(0, 0, [0] * HIST_STAGES, False))
    # Outcome at or past saturation
    base = 0x0000_0000_ABCD_0000
    for out_offset in (0xFFFD, 0xFFFE, 0xFFFF, 0x10000):
        cases.append(make_case(base, base + out_offset, [base + out_offset - k for k in range(HIST_STAGES)], False))
    return cases


def random_cases(rng):
    cases = []
    for _ in range(RANDOM_CASES):
        kind = rng.randrange(4)
        if kind == 0:
            base = rng.getrandbits(63)
        else:
            # Low parts near a boundary, where the part carries matter
            base = rng.getrandbits(47) << 16 | rng.choice([0, 1, 0xFFFE, 0xFFFF, rng.getrandbits(16)])
            if kind == 2:
                base |= 0xFFFF << 16
            if kind == 3:
                base |= 0xFFFF_FFFF << 16
            base &= (1 << 63) - 1
        span = rng.choice([rng.randrange(1, 0x40), rng.randrange(0xFFF0, 0x10010), rng.getrandbits(40)])
        out = base + span
        stages = []
        for _ in range(HIST_STAGES):
            pick = rng.randrange(6)
            if pick == 0:
                ts = WALK_VALUE
            elif pick == 1:
                ts = base - rng.randrange(1, 0x20000)
            elif pick == 2:
                ts = out + rng.randrange(1, 0x20000)
            elif pick == 3:
                ts = base + rng.choice([0xFFFD, 0xFFFE, 0xFFFF, 0x10000])
            else:
                ts = base + rng.randrange(0, span + 1)
            stages.append(ts & TS_MASK)
        cases.append(make_case(base, out, stages, rng.randrange(5) == 0))
    return cases


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(SEED)
    cases = edge_cases() + random_cases(rng)

    # One word of the count, then 24 words a case: risk flag, ingress,
    # stages 1 to 10, outcome cycle, deltas of stages 1 to 11
    words = [len(cases)]
    for case in cases:
        words.append(int(case["risk"]))
        words.append(case["base"])
        words.extend(case["stages"])
        words.append(case["out"])
        words.extend(case["expected"])
    assert len(words) == 1 + WORDS_PER_CASE * len(cases)

    out = pathlib.Path(args.out) / "cases.hex"
    out.write_text("".join(f"{w:016x}\n" for w in words), encoding="ascii")

    kinds = {"zero": 0, "sat": 0, "below_sat": 0, "none": 0}
    for case in cases:
        for value in case["expected"]:
            kinds["zero"] += value == 0
            kinds["sat"] += value == DELTA_SAT
            kinds["below_sat"] += value == DELTA_SAT - 1
            kinds["none"] += value == DELTA_NONE
    print(f"gen: {len(cases)} cases, deltas of 0: {kinds['zero']}, 0xFFFD: {kinds['below_sat']}, "
          f"0xFFFE: {kinds['sat']}, 0xFFFF: {kinds['none']}")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Run the property testbenches against planted faults, each in a copy."""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

# Deliberate test bugs. Each is applied to a copy of the repository, and the
# test must then fail on an assertion of the named property.
PLANTED = [
    {
        "name": "held_from_old_count",
        "file": "rtl/common/ut_tag_hold.sv",
        "old": "held_r[t] <= count_nxt[t] != '0;",
        "new": "held_r[t] <= count_r[t] != '0;",
        "test": "unit-tags_props",
        "property": "t_held",
    },
    {
        "name": "queue_reject_not_counted",
        "file": "rtl/decision/ut_order_builder.sv",
        "old": ".i_add       (i_dec_valid && i_dec.kind == DK_DEC),",
        "new": ".i_add       (i_dec_valid && i_dec.kind == DK_DEC && !queue_rej),",
        "test": "unit-tags_props",
        "property": "t_held",
    },
    {
        "name": "lost_outcome_stays_held",
        "file": "rtl/audit/ut_audit_queue.sv",
        "old": ".i_remove({o_lost_out, o_lost_rej, out_pop, rej_pop}),",
        "new": ".i_remove({1'b0, o_lost_rej, out_pop, rej_pop}),",
        "test": "unit-tags_props",
        "property": "t_held",
    },
    {
        "name": "pop_releases_other_head",
        "file": "rtl/audit/ut_audit_queue.sv",
        "old": "out_head.meta.info.trace.tag,\n        rej_head.meta.info.trace.tag",
        "new": "rej_head.meta.info.trace.tag,\n        out_head.meta.info.trace.tag",
        "test": "unit-tags_props",
        "property": "t_held",
    },
    {
        "name": "join_drops_log",
        "file": "rtl/top/ut_event_map.sv",
        "old": "assign o_tag_held = i_bld_tag_held | i_log_tag_held;",
        "new": "assign o_tag_held = i_bld_tag_held;",
        "test": "unit-tags_props",
        "property": "u_join_props.t_held",
    },
    {
        "name": "last_free_of_group",
        "file": "rtl/book/ut_book_tags.sv",
        "old": "for (int unsigned b = TAG_GROUP_W; b > 0; b--) begin",
        "new": "for (int unsigned b = 1; b <= TAG_GROUP_W; b++) begin",
        "test": "unit-tags_props",
        "property": "t_next_rule",
    },
    {
        "name": "held_not_registered",
        "file": "rtl/book/ut_book_tags.sv",
        "old": "held_r <= i_held;",
        "new": "held_r <= '0;",
        "test": "unit-tags_props",
        "property": "t_free_tag",
    },
    {
        "name": "aborted_pairs_kept",
        "file": "rtl/decision/ut_order_builder.sv",
        "old": "if (result_push || sent_load) begin\n        open_pairs_r <= '0;",
        "new": "if (sent_load) begin\n        open_pairs_r <= '0;",
        "test": "unit-builder",
        "property": "b_sent_pairs",
    },
    {
        "name": "sent_at_burst_end",
        "file": "rtl/decision/ut_order_builder.sv",
        "old": "sent_valid_r <= sent_push;",
        "new": "sent_valid_r <= sent_load;",
        "test": "unit-builder",
        "property": "b_sent_at_take",
    },
]


def run_one(fault, work):
    """Copy, plant, run; killed only when the named property fails."""
    copy = os.path.join(work, fault["name"])
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git"))
    path = os.path.join(copy, fault["file"])
    with open(path) as handle:
        text = handle.read()
    if text.count(fault["old"]) != 1:
        return fault, "line gone", 0.0
    with open(path, "w") as handle:
        handle.write(text.replace(fault["old"], fault["new"]))
    start = time.monotonic()
    result = subprocess.run(["make", "-s", fault["test"], "BUILD=build"], cwd=copy,
                            capture_output=True, text=True, timeout=1800)
    seconds = time.monotonic() - start
    log_path = os.path.join(copy, "build", "unit", fault["test"][len("unit-"):], "sim.log")
    log = ""
    if os.path.exists(log_path):
        with open(log_path, errors="replace") as handle:
            log = handle.read()
    if re.search(r"^\S+:\d+: error:", log, re.M):
        verdict = "build error"
    elif result.returncode == 0:
        verdict = "survived"
    elif re.search(r"Scope: \S*\." + re.escape(fault["property"]) + r"$", log, re.M):
        verdict = "killed"
    else:
        verdict = "failed elsewhere"
    shutil.rmtree(copy, ignore_errors=True)
    return fault, verdict, seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "props_planted"))
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    work = os.path.abspath(args.work)
    os.makedirs(work, exist_ok=True)
    killed = 0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for fault, verdict, seconds in pool.map(lambda f: run_one(f, work), PLANTED):
            killed += verdict == "killed"
            print(f"{fault['name']:28s} {fault['test']:16s} {verdict:16s} {seconds:6.1f} s "
                  f"(must fail on {fault['property']})", flush=True)
    print(f"{killed} passed, {len(PLANTED) - killed} failed")
    return 0 if killed == len(PLANTED) else 1


if __name__ == "__main__":
    sys.exit(main())

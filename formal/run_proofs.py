#!/usr/bin/env python3
"""Run the SymbiYosys proofs and the planted-bug checks, and count the results."""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
FORMAL = ROOT / "formal"

# Proofs: sby file and task. Each must end in PASS.
PROOFS = [
    ("arbiter/arbiter.sby", "cover"),
    ("cfg/cfg.sby", "prove"),
    ("cfg/cfg.sby", "cover"),
    ("arbiter/arbiter.sby", "prove_medium"),
    ("arbiter/arbiter.sby", "prove_small"),
    ("log/ring.sby", "prove"),
    ("log/ring.sby", "cover"),
    ("log/ring.sby", "cover_reset"),
    ("builder/burst.sby", "prove"),
    ("builder/burst.sby", "cover"),
    ("tags/tags.sby", "bld_prove"),
    ("tags/tags.sby", "bld_cover"),
    ("tags/tags.sby", "log_prove"),
    ("tags/tags.sby", "log_cover"),
    ("tags/tags.sby", "alloc_prove"),
    ("tags/tags.sby", "alloc_cover"),
]

# Larger sizes, outside CI: a few minutes each
PROOFS_LARGE = [
    ("arbiter/arbiter.sby", "prove_large"),
]

# Deliberate test bugs. Each is applied to a copy of one RTL file, and the
# named task must then fail with a counterexample.
MUTANTS = [
    {
        "name": "live_end_keeps_expected",
        "sby": "arbiter/arbiter.sby",
        "file": "rtl/ingress/ut_feed_arbiter.sv",
        "old": "            if (live_end_good) begin\n              exp_r <= exp_r + 1'b1;",
        "new": "            if (live_end_good) begin\n              exp_r <= exp_r;",
        "task": "bmc",
    },
    {
        "name": "commit_ignores_boundary",
        "sby": "arbiter/arbiter.sby",
        "file": "rtl/ingress/ut_feed_arbiter.sv",
        "old": "assign commit_go = commit_pending && !skid_valid_r && !msg_open_r;",
        "new": "assign commit_go = commit_pending && !skid_valid_r;",
        "task": "bmc",
    },
    {
        "name": "read_past_written",
        "sby": "arbiter/arbiter.sby",
        "file": "rtl/ingress/ut_feed_arbiter.sv",
        "old": "assign rd_avail = rp_off_r < head_len[fwd_line_r];",
        "new": "assign rd_avail = rp_off_r <= head_len[fwd_line_r];",
        "task": "bmc",
    },
    {
        "name": "shadow_write_to_active_bank",
        "sby": "cfg/cfg.sby",
        "file": "rtl/cfg/ut_cfg_pair.sv",
        "old": "table_waddr[t] = init_done_r ? {!sel_r[t][req_pair_r], req_pair_r} : walk_r;",
        "new": "table_waddr[t] = init_done_r ? {sel_r[t][req_pair_r], req_pair_r} : walk_r;",
        "task": "bmc",
    },
    {
        "name": "select_flips_on_struct_clear",
        "sby": "cfg/cfg.sby",
        "file": "rtl/cfg/ut_cfg_pair.sv",
        "old": "end else if (flip[t]) begin",
        "new": "end else if (flip[t] || i_struct_clear) begin",
        "task": "bmc",
    },
    {
        "name": "commit_ends_at_risk",
        "sby": "cfg/cfg.sby",
        "file": "rtl/cfg/ut_cfg_commit.sv",
        "old": "assign o_busy = outstanding != '0;",
        "new": "assign o_busy = out_risk_r;",
        "task": "bmc",
    },
    {
        "name": "globals_switch_at_risk",
        "sby": "cfg/cfg.sby",
        "file": "rtl/cfg/ut_cfg_commit.sv",
        "old": "end else if (flip_lim) begin\n      risk_active_r <= risk_shadow_r;",
        "new": "end else if (flip_risk) begin\n      risk_active_r <= risk_shadow_r;",
        "task": "bmc",
    },
    {
        "name": "ring_last_early",
        "sby": "log/ring.sby",
        "file": "rtl/audit/ut_audit_ring.sv",
        "old": "assign o_tlast = (beat_r == beat_t'(LOG_BEATS - 1));",
        "new": "assign o_tlast = (beat_r == beat_t'(LOG_BEATS - 2));",
        "task": "bmc",
    },
    {
        "name": "ring_record_cut_short",
        "sby": "log/ring.sby",
        "file": "rtl/audit/ut_audit_ring.sv",
        "old": "assign last_take = take && (beat_r == beat_t'(LOG_BEATS - 1));",
        "new": "assign last_take = take && (beat_r == beat_t'(LOG_BEATS - 2));",
        "task": "bmc",
    },
    {
        "name": "ring_beat_without_ready",
        "sby": "log/ring.sby",
        "file": "rtl/audit/ut_audit_ring.sv",
        "old": "end else if (take) begin\n      beat_r <= beat_r + 1'b1;",
        "new": "end else if (out_valid_r) begin\n      beat_r <= beat_r + 1'b1;",
        "task": "bmc",
    },
    {
        "name": "ring_discard_keeps_staged",
        "sby": "log/ring.sby",
        "file": "rtl/audit/ut_audit_ring.sv",
        "old": "assign rd_addr = overflow ? rd_ptr_r + 1'b1 : rd_ptr_r;",
        "new": "assign rd_addr = rd_ptr_r;",
        "task": "bmc",
    },
    {
        "name": "ring_fill_counts_discard",
        "sby": "log/ring.sby",
        "file": "rtl/audit/ut_audit_ring.sv",
        "old": "count_r <= count_r + LOG_FILL_W'(i_wr_valid && !overflow) - LOG_FILL_W'(start);",
        "new": "count_r <= count_r + LOG_FILL_W'(i_wr_valid) - LOG_FILL_W'(start);",
        "task": "bmc",
    },
    {
        "name": "ring_full_early",
        "sby": "log/ring.sby",
        "file": "rtl/audit/ut_audit_ring.sv",
        "old": "assign full = (32'(count_r) == LOG_DEPTH);",
        "new": "assign full = (32'(count_r) == LOG_DEPTH - 1);",
        "task": "bmc",
    },
    {
        "name": "flush_without_abort",
        "sby": "builder/burst.sby",
        "file": "rtl/decision/ut_order_builder.sv",
        "old": "        load = 1'b1;\n        load_last = 1'b1;\n        load_abort = 1'b1;",
        "new": "        load = 1'b1;\n        load_last = 1'b1;\n        load_abort = 1'b0;",
        "task": "bmc",
    },
    {
        "name": "abort_drops_last",
        "sby": "builder/burst.sby",
        "file": "rtl/decision/ut_order_builder.sv",
        "old": "ord_last_r  <= load_last;",
        "new": "ord_last_r  <= load_last && !load_abort;",
        "task": "bmc",
    },
    {
        "name": "idle_kill_sends_abort",
        "sby": "builder/burst.sby",
        "file": "rtl/decision/ut_order_builder.sv",
        "old": "kill_req = 1'b1;",
        "new": "kill_req = 1'b1; load = port_free; load_last = 1'b1; load_abort = 1'b1;",
        "task": "bmc",
    },
    {
        "name": "held_beat_is_leg_a",
        "sby": "builder/burst.sby",
        "file": "rtl/decision/ut_order_builder.sv",
        "old": "if (hold_load) hold_r <= record(head, last_leg(head.basket));",
        "new": "if (hold_load) hold_r <= record(head, leg_t'(0));",
        "task": "bmc",
    },
    {
        "name": "leg_c_before_leg_b",
        "sby": "builder/burst.sby",
        "file": "rtl/decision/ut_order_builder.sv",
        "old": "load_data = leg_b_r;",
        "new": "load_data = hold_r;",
        "task": "bmc",
    },
    {
        "name": "basket_leg_c_dropped",
        "sby": "builder/burst.sby",
        "file": "rtl/decision/ut_order_builder.sv",
        "old": "if (hold_load) hold_r <= record(head, last_leg(head.basket));",
        "new": "if (hold_load) hold_r <= record(head, leg_t'(1));",
        "task": "bmc",
    },
    {
        "name": "basket_starts_as_pair",
        "sby": "builder/burst.sby",
        "file": "rtl/decision/ut_order_builder.sv",
        "old": "members_nxt = 1;\n            state_nxt = head.basket ? B_LEG_B : B_HOLD;",
        "new": "members_nxt = 1;\n            state_nxt = B_HOLD;",
        "task": "bmc",
    },
    {
        "name": "leg_b_ignores_kill",
        "sby": "builder/burst.sby",
        "file": "rtl/decision/ut_order_builder.sv",
        "old": "leg c is held\n          if (i_kill) begin",
        "new": "leg c is held\n          if (1'b0) begin",
        "task": "bmc",
    },
    {
        "name": "good_end_without_last",
        "sby": "builder/burst.sby",
        "file": "rtl/decision/ut_order_builder.sv",
        "old": "take_req = 1'b1;\n              load_last = 1'b1;",
        "new": "take_req = 1'b1;\n              load_last = !head.fend.good;",
        "task": "bmc",
    },
    {
        "name": "good_end_continues_burst",
        "sby": "builder/burst.sby",
        "file": "rtl/decision/ut_order_builder.sv",
        "old": "if (head.kind == DK_FRAME_END) begin",
        "new": "if ((head.kind == DK_FRAME_END) && !head.fend.good) begin",
        "task": "bmc",
    },
    {
        "name": "port_ignores_ready",
        "sby": "builder/burst.sby",
        "file": "rtl/decision/ut_order_builder.sv",
        "old": "assign port_free = !ord_valid_r || i_ord_ready;",
        "new": "assign port_free = 1'b1;",
        "task": "bmc",
    },
    {
        "name": "kill_in_hold_sends_nothing",
        "sby": "builder/burst.sby",
        "file": "rtl/decision/ut_order_builder.sv",
        "old": "B_HOLD: begin\n          if (i_kill) begin\n            if (port_free) begin\n              load = 1'b1;",
        "new": "B_HOLD: begin\n          if (i_kill) begin\n            if (port_free) begin\n              load = 1'b0;",
        "task": "bmc",
    },
    {
        "name": "aborted_pairs_kept",
        "sby": "builder/burst.sby",
        "file": "rtl/decision/ut_order_builder.sv",
        "old": "if (result_push || sent_load) begin\n        open_pairs_r <= '0;",
        "new": "if (sent_load) begin\n        open_pairs_r <= '0;",
        "task": "bmc",
    },
    {
        "name": "sent_at_burst_end",
        "sby": "builder/burst.sby",
        "file": "rtl/decision/ut_order_builder.sv",
        "old": "sent_valid_r <= sent_push;",
        "new": "sent_valid_r <= sent_load;",
        "task": "bmc",
    },
    {
        "name": "queue_reject_not_counted",
        "sby": "tags/tags.sby",
        "file": "rtl/decision/ut_order_builder.sv",
        "old": ".i_add       (i_dec_valid && i_dec.kind == DK_DEC),",
        "new": ".i_add       (i_dec_valid && i_dec.kind == DK_DEC && !queue_rej),",
        "task": "bld_bmc",
    },
    {
        "name": "member_pair_from_id",
        "sby": "tags/tags.sby",
        "file": "rtl/decision/ut_order_builder.sv",
        "old": "pair: member.pair,",
        "new": "pair: member.order_id[ORDER_ID_W-1-:PAIR_W],",
        "task": "bld_bmc",
    },
    {
        "name": "held_from_old_count",
        "sby": "tags/tags.sby",
        "file": "rtl/common/ut_tag_hold.sv",
        "old": "held_r[t] <= count_nxt[t] != '0;",
        "new": "held_r[t] <= count_r[t] != '0;",
        "task": "bld_bmc",
    },
    {
        "name": "lost_outcome_stays_held",
        "sby": "tags/tags.sby",
        "file": "rtl/audit/ut_audit_queue.sv",
        "old": ".i_remove({o_lost_out, o_lost_rej, out_pop, rej_pop}),",
        "new": ".i_remove({1'b0, o_lost_rej, out_pop, rej_pop}),",
        "task": "log_bmc",
    },
    {
        "name": "pop_releases_other_head",
        "sby": "tags/tags.sby",
        "file": "rtl/audit/ut_audit_queue.sv",
        "old": "out_head.meta.info.trace.tag,\n        rej_head.meta.info.trace.tag",
        "new": "rej_head.meta.info.trace.tag,\n        out_head.meta.info.trace.tag",
        "task": "log_bmc",
    },
    {
        "name": "current_tag_is_candidate",
        "sby": "tags/tags.sby",
        "file": "rtl/book/ut_book_tags.sv",
        "old": "free_rot[NUM_MSG_TAGS-1] = 1'b0;",
        "new": "free_rot[NUM_MSG_TAGS-1] = free_rot[NUM_MSG_TAGS-1];",
        "task": "alloc_bmc",
    },
    {
        "name": "last_free_of_group",
        "sby": "tags/tags.sby",
        "file": "rtl/book/ut_book_tags.sv",
        "old": "for (int unsigned b = TAG_GROUP_W; b > 0; b--) begin",
        "new": "for (int unsigned b = 1; b <= TAG_GROUP_W; b++) begin",
        "task": "alloc_bmc",
    },
    {
        "name": "held_not_registered",
        "sby": "tags/tags.sby",
        "file": "rtl/book/ut_book_tags.sv",
        "old": "held_r <= i_held;",
        "new": "held_r <= '0;",
        "task": "alloc_bmc",
    },
]


def sby_status(workdir: Path, returncode: int) -> str:
    """Read the final status word from sby's log; a missing one is an error."""
    log = workdir / "logfile.txt"
    if log.exists():
        found = re.findall(r"DONE \((\w+), rc=\d+\)", log.read_text(errors="replace"))
        if found:
            return found[-1]
    return f"ERROR(rc={returncode})"


def cpu_seconds(workdir: Path) -> str:
    """CPU time of the run's processes, as sby sums it up."""
    log = workdir / "logfile.txt"
    if log.exists():
        found = re.findall(r"Elapsed process time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)",
                           log.read_text(errors="replace"))
        if found:
            return found[-1]
    return "-"


def failed_asserts(workdir: Path) -> list[str]:
    log = workdir / "logfile.txt"
    if not log.exists():
        return []
    names = re.findall(r"failed assertion \S*?\\?([\w.\[\]]+) at", log.read_text(errors="replace"))
    return sorted({name.split(".")[-1] for name in names})


def run_sby(sby: Path, task: str, workdir: Path, timeout: int) -> tuple[str, float]:
    env = dict(os.environ, TMPDIR="/tmp")
    start = time.monotonic()
    try:
        proc = subprocess.run(
            ["sby", "-f", "-d", str(workdir), str(sby), task],
            cwd=sby.parent,
            env=env,
            stdout=subprocess.DEVNULL,
            stderr=subprocess.STDOUT,
            timeout=timeout,
        )
        status = sby_status(workdir, proc.returncode)
    except subprocess.TimeoutExpired:
        status = "TIMEOUT"
    return status, time.monotonic() - start


def mutant_sby(mutant: dict, build: Path) -> Path:
    """Copy the sby file with the mutated RTL file in place of the original."""
    base = FORMAL / mutant["sby"]
    where = build / "mutants" / mutant["name"]
    if where.exists():
        shutil.rmtree(where)
    where.mkdir(parents=True)
    source = (ROOT / mutant["file"]).read_text()
    if source.count(mutant["old"]) != 1:
        raise RuntimeError(f"{mutant['name']}: line not found once in {mutant['file']}")
    copy = where / Path(mutant["file"]).name
    copy.write_text(source.replace(mutant["old"], mutant["new"]))
    original = os.path.relpath(ROOT / mutant["file"], base.parent)
    text = base.read_text()
    if text.count(original) != 1:
        raise RuntimeError(f"{mutant['name']}: {original} not listed once in {base}")
    sby = where / base.name
    text = text.replace(original, str(copy))
    text = re.sub(r"^(\.\./\S+|ut_\S+)$", lambda m: str((base.parent / m.group(1)).resolve()),
                  text, flags=re.M)
    sby.write_text(text)
    return sby


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=str(ROOT / "build" / "formal"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=240, help="seconds per run")
    parser.add_argument("--large", action="store_true", help="run the larger proofs only")
    parser.add_argument("--only", default="", help="run only the runs whose name contains this")
    args = parser.parse_args()

    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)

    runs = []
    for sby, task in PROOFS_LARGE if args.large else PROOFS:
        name = f"{Path(sby).stem}_{task}"
        runs.append((name, FORMAL / sby, task, build / name, "PASS"))
    for mutant in [] if args.large else MUTANTS:
        name = f"mutant_{mutant['name']}"
        try:
            sby = mutant_sby(mutant, build)
        except RuntimeError as err:
            print(f"{name:40s} ERROR    {err}")
            runs.append((name, None, None, None, "FAIL"))
            continue
        runs.append((name, sby, mutant["task"], sby.parent / "run", "FAIL"))

    runs = [run for run in runs if args.only in run[0]]

    def one(run):
        name, sby, task, workdir, want = run
        if sby is None:
            return name, "ERROR", 0.0, "-", want, []
        status, seconds = run_sby(sby, task, workdir, args.timeout)
        return name, status, seconds, cpu_seconds(workdir), want, failed_asserts(workdir)

    passed = 0
    failed = 0
    start = time.monotonic()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for name, status, seconds, cpu, want, asserts in pool.map(one, runs):
            ok = status == want
            passed += ok
            failed += not ok
            note = "" if want == "PASS" else " planted bug, must fail"
            if asserts:
                note += " on " + ", ".join(asserts)
            print(f"{name:40s} {status:8s} {seconds:6.1f} s, cpu {cpu:>4s} s{note}", flush=True)
    print(f"total {time.monotonic() - start:.1f} s")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())

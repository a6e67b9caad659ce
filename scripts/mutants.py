#!/usr/bin/env python3
"""Draw and run planted RTL faults (mutants) for the mutation check."""

import argparse
import csv
import hashlib
import os
import random
import re
import shutil
import subprocess
import sys
import tempfile
import threading
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "waiver", "proof"]
PROOFS = os.path.join(ROOT, "formal", "mutants", "proved.tsv")
PROOF_FIELDS = ["id", "digest", "commit", "partitions", "strategy", "seconds", "jobs"]

# Fixed operator list: (name, pattern, replacement), tried in this order
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<=!])<(?![<=])", "<="),
    ("ge-to-gt", r">=", ">"),
    ("plus-to-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus-to-plus", r"(?<=\s)-(?=\s)", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[A-Za-z_(])", ""),
    ("bitand-to-bitor", r"(?<=\s)&(?=\s)", "|"),
]

CONTROL = re.compile(r"\b(if|case|else|state|valid|ready|busy|done|last|abort|kill|pending|full|empty|stall)\b|&&|\|\|")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|parameter|localparam|typedef|function|endfunction|assert|a_|else \$error|\$)")


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs: each row is one planted fault, applied only to a copy.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def proof_files(row):
    """Files that a row's proof reads: its configuration, the RTL and harnesses it names."""
    config = row["proof"] or f"formal/mutants/m{row['id']}.eqy"
    with open(os.path.join(ROOT, config)) as handle:
        text = handle.read()
    names = {row["file"], config}
    names |= {"rtl/" + name for name in re.findall(r"\{rtl\}/(\S+)", text)}
    names |= {"formal/mutants/" + name for name in re.findall(r"\{here\}/(\S+)", text)}
    return sorted(names)


def proof_digest(row):
    """Digest of the row's change and of every file its proof reads, as they stand."""
    digest = hashlib.sha256("\t".join([row["file"], row["line"], row["old"], row["new"]]).encode())
    for name in proof_files(row):
        with open(os.path.join(ROOT, name), "rb") as handle:
            digest.update(b"\0" + name.encode() + b"\0" + handle.read())
    return digest.hexdigest()[:16]


def read_proofs():
    if not os.path.exists(PROOFS):
        return {}
    with open(PROOFS) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return {record["id"]: record for record in csv.DictReader(lines, delimiter="\t")}


def write_proof(record):
    records = read_proofs()
    records[record["id"]] = record
    with open(PROOFS, "w") as handle:
        handle.write("# Passed equivalence proofs of planted faults, written by formal/mutants/prove.py.\n")
        writer = csv.DictWriter(handle, fieldnames=PROOF_FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for ident in sorted(records, key=int):
            writer.writerow(records[ident])


def proof_current(row, records):
    """True only if the row's last passed proof read exactly today's files."""
    record = records.get(row["id"])
    if record is None:
        return False
    try:
        return record["digest"] == proof_digest(row)
    except OSError:
        return False


def candidate_lines(files):
    """Lines that hold at least one operator, outside assertions and comments."""
    found = []
    for path in files:
        in_assert = False
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, 1):
                if "ifndef SYNTHESIS" in text:
                    in_assert = True
                if in_assert and "`endif" in text:
                    in_assert = False
                    continue
                if in_assert or SKIP.match(text) or not text.strip():
                    continue
                code = text.split("//")[0]
                if any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                    kind = "control" if CONTROL.search(code) else "data"
                    found.append((path, number, kind, text.rstrip("\n")))
    return found


def shuf(items, count, seed):
    """Draw with shuf, fed by a seeded byte stream so a draw can be repeated."""
    source = tempfile.NamedTemporaryFile(delete=False)
    source.write(random.Random(seed).randbytes(1 << 16))
    source.close()
    lines = "\n".join(str(i) for i in range(len(items))) + "\n"
    out = subprocess.run(["shuf", "--random-source", source.name], input=lines,
                         capture_output=True, text=True, check=True).stdout.split()
    os.unlink(source.name)
    return [items[int(i)] for i in out[:count]] if count else [items[int(i)] for i in out]


def added_lines(path, since):
    """Line numbers of the file's current text that commit `since` did not have."""
    diff = subprocess.run(["git", "-C", ROOT, "diff", "-U0", since, "--", path],
                          capture_output=True, text=True, check=True).stdout
    added = set()
    for start, count in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        first = int(start)
        added.update(range(first, first + (1 if count == "" else int(count))))
    return added


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    lines = [c for c in candidate_lines(args.files) if (c[0], str(c[1])) not in taken]
    if args.since:
        fresh = {path: added_lines(path, args.since) for path in args.files}
        lines = [c for c in lines if c[1] in fresh[c[0]]]
    control = shuf([c for c in lines if c[2] == "control"], 0, args.seed)
    data = shuf([c for c in lines if c[2] == "data"], 0, args.seed + 1)
    want_control = (args.count + 1) // 2
    picked = control[:want_control] + data[:args.count - want_control]
    if len(picked) < args.count:
        picked += [c for c in control[want_control:] + data if c not in picked][:args.count - len(picked)]
    next_id = max([int(row["id"]) for row in rows], default=0) + 1
    for path, number, kind, text in picked:
        code = text.split("//")[0]
        for name, pattern, replacement in OPERATORS:
            match = re.search(pattern, code)
            if match:
                new = code[:match.start()] + replacement + code[match.end():] + text[len(code):]
                rows.append({"id": next_id, "unit": args.unit, "file": path, "line": number,
                             "kind": kind, "operator": name, "old": text.strip(),
                             "new": new.strip(), "test": args.test, "waiver": "", "proof": ""})
                next_id += 1
                break
    write_table(rows)
    print(f"drew {len(picked)} rows for {args.unit}")


def holds(lines, number, text):
    return 0 < number <= len(lines) and lines[number - 1].strip() == text


def follow(row):
    """Line of the row's statement in the working tree, or None when it is gone.

    A row names the line as it stood when it was drawn or last checked. When
    later edits moved the statement, we take the newest commit whose file
    holds the old text at the row's line and carry that line through the diff
    from there, so that a statement written again elsewhere is never taken.
    """
    path = os.path.join(ROOT, row["file"])
    number = int(row["line"])
    with open(path) as handle:
        if holds(handle.readlines(), number, row["old"]):
            return number
    commits = subprocess.run(["git", "-C", ROOT, "log", "--format=%H", "--", row["file"]],
                             capture_output=True, text=True).stdout.split()
    for commit in commits:
        shown = subprocess.run(["git", "-C", ROOT, "show", f"{commit}:{row['file']}"],
                               capture_output=True, text=True)
        if shown.returncode != 0 or not holds(shown.stdout.splitlines(), number, row["old"]):
            continue
        diff = subprocess.run(["git", "-C", ROOT, "diff", "-U0", commit, "--", row["file"]],
                              capture_output=True, text=True, check=True).stdout
        shift = 0
        for start, count, new_start, new_count in re.findall(
                r"^@@ -(\d+)(?:,(\d+))? \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
            removed = 1 if count == "" else int(count)
            added = 1 if new_count == "" else int(new_count)
            # An empty side's start is the line above it
            first = int(start) + (0 if removed else 1)
            new_first = int(new_start) + (0 if added else 1)
            if number < first:
                break
            if number < first + removed:
                return None
            shift = new_first + added - first - removed
        return number + shift
    return None


def apply(copy, row):
    path = os.path.join(copy, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    number = row["at"]
    if number is None or not holds(lines, number, row["old"]):
        return False
    index = number - 1
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return True


sys.path.insert(0, os.path.join(ROOT, "tools"))
from sim_verdict import classify  # noqa: E402


# Tests that run longest, started first so that they do not finish last.
# Top-level targets come before every unit.
LONG_UNITS = ["unit-est", "unit-arbiter", "unit-lookup", "unit-builder", "unit-decision", "unit-mon"]


def cost(row):
    test = row["test"]
    if not test.startswith("unit-"):
        return 0
    return 1 + LONG_UNITS.index(test) if test in LONG_UNITS else 1 + len(LONG_UNITS)


class Slots:
    """Job slots: make's job pool when run under make -j, else the runner's own."""

    def __init__(self):
        self.fifo = None
        for word in os.environ.get("MAKEFLAGS", "").split():
            if word.startswith("--jobserver-auth=fifo:"):
                self.fifo = os.open(word.split(":", 1)[1], os.O_RDWR)
        # make gave this recipe one slot of its own
        self.own = threading.Lock()

    def take(self):
        if self.fifo is None or self.own.acquire(blocking=False):
            return None
        return os.read(self.fifo, 1)

    def give(self, token):
        if token is None:
            if self.fifo is not None:
                self.own.release()
        else:
            os.write(self.fifo, token)


def run_one(row, work, cases, slots):
    token = slots.take()
    try:
        return run_copy(row, work, cases)
    finally:
        slots.give(token)


def run_copy(row, work, cases):
    copy = os.path.join(work, f"m{row['id']}")
    shutil.rmtree(copy, ignore_errors=True)
    skip = shutil.ignore_patterns("build", ".git")
    shutil.copytree(ROOT, copy, ignore=lambda folder, names: set(skip(folder, names)) |
                    {name for name in names if os.path.join(folder, name) == work})
    if not apply(copy, row):
        return row, "line gone", ""
    # The captures do not depend on the RTL, so every copy reads one set
    result = subprocess.run(["make", "-s", row["test"], "BUILD=build", f"TB_CASES={cases}"], cwd=copy,
                            capture_output=True, text=True, timeout=1800)
    log = result.stdout + result.stderr
    for name in ("sim.log",):
        for base, _, files in os.walk(os.path.join(copy, "build")):
            if name in files:
                with open(os.path.join(base, name), errors="replace") as handle:
                    log += handle.read()
    kind = classify(log)
    if result.returncode == 0:
        verdict = "survived"
    elif kind == "build":
        verdict = "build error"
    elif kind == "runtime":
        verdict = "killed"
    else:
        # gen.py does not depend on the RTL, so a clean log with a failing
        # make means the post-run checker caught the fault
        verdict = "killed"
    shutil.rmtree(copy, ignore_errors=True)
    return row, verdict, log[-2000:]


def run(args):
    rows = read_table()
    if args.unit:
        rows = [row for row in rows if row["unit"] in args.unit]
    work = os.path.abspath(args.work)
    os.makedirs(work, exist_ok=True)
    cases = os.path.abspath(args.cases) if args.cases else os.path.join(work, "cases")
    if any(not row["test"].startswith("unit-") for row in rows):
        subprocess.run(["make", "-s", "tb-cases", f"BUILD={work}", f"TB_CASES={cases}"], cwd=ROOT, check=True)
    for row in rows:
        row["at"] = follow(row)
    slots = Slots()
    order = sorted(rows, key=cost)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        done = {row["id"]: result for row, result in
                zip(order, pool.map(lambda row: run_one(row, work, cases, slots), order))}
    results = [done[row["id"]] for row in rows]
    failed = 0
    waived = 0
    records = read_proofs()
    report = os.path.join(work, "report.tsv")
    with open(report, "w") as handle:
        for row, verdict, log in results:
            if verdict in ("build error", "line gone"):
                # A row that cannot run is no kill
                verdict += ", row to be pruned"
                failed += 1
            elif verdict != "killed" and row.get("proof") and proof_current(row, records):
                verdict += " (proved equivalent: " + row["proof"] + ")"
            elif verdict != "killed" and row.get("proof"):
                # A proof of other RTL, or none on record, leaves the survivor unexplained
                verdict += " (proof out of date: run formal/mutants/prove.py " + row["id"] + ")"
                failed += 1
            elif verdict != "killed" and row.get("waiver"):
                verdict += " (waived: " + row["waiver"] + ")"
                waived += 1
            elif verdict != "killed":
                failed += 1
            if row["at"] is not None and str(row["at"]) != row["line"]:
                verdict += f" (line now {row['at']})"
            handle.write(f"{row['id']}\t{row['unit']}\t{row['file']}:{row['line']}\t{verdict}\n")
            print(f"mutant {row['id']:>3} {row['unit']:<10} {row['file']}:{row['line']:<5} {verdict}")
            if verdict != "killed":
                with open(os.path.join(work, f"m{row['id']}.log"), "w") as out:
                    out.write(log)
    if waived > 2:
        print(f"{waived} waivers, more than the two allowed")
        failed += waived - 2
    killed = sum(1 for _, verdict, _ in results if verdict == "killed")
    print(f"{killed} passed, {failed} failed")
    if args.total:
        with open(args.total, "w") as handle:
            handle.write(f"{killed} passed, {failed} failed\n")
    return 1 if failed else 0


def proofs(args):
    """List each proved row and whether its proof is of today's files."""
    records = read_proofs()
    stale = 0
    for row in read_table():
        if not row.get("proof"):
            continue
        current = proof_current(row, records)
        stale += 0 if current else 1
        record = records.get(row["id"], {})
        state = "current" if current else "out of date"
        print(f"row {row['id']:>3} {row['proof']:<24} {state:<12} proved on {record.get('commit', 'nothing')}")
    return 1 if stale else 0


def prune(args):
    """Drop rows whose mutant does not build or whose line is gone."""
    gone = set()
    report = os.path.join(os.path.abspath(args.work), "report.tsv")
    with open(report) as handle:
        for line in handle:
            ident, _, _, verdict = line.rstrip("\n").split("\t")
            if verdict.startswith(("build error", "line gone")):
                gone.add(ident)
    rows = [row for row in read_table() if row["id"] not in gone]
    write_table(rows)
    print(f"pruned {len(gone)} rows")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--unit", required=True)
    p_draw.add_argument("--test", required=True)
    p_draw.add_argument("--count", type=int, required=True)
    p_draw.add_argument("--seed", type=int, default=1)
    p_draw.add_argument("--since", help="draw only from lines added since this commit")
    p_draw.add_argument("files", nargs="+")
    p_run = sub.add_parser("run")
    p_run.add_argument("--unit", action="append")
    p_run.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    p_run.add_argument("--work", default=os.path.join(ROOT, "build", "mutants"))
    p_run.add_argument("--total", help="file for the closing pass and fail count")
    p_run.add_argument("--cases", help="captures of the top-level tests, made here when missing")
    sub.add_parser("proofs")
    p_prune = sub.add_parser("prune")
    p_prune.add_argument("--work", default=os.path.join(ROOT, "build", "mutants"))
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "prune":
        prune(args)
        return 0
    if args.command == "proofs":
        return proofs(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())

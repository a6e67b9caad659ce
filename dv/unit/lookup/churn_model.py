#!/usr/bin/env python3
"""Model of the instrument table under insert and delete churn at a fixed key count."""
import argparse
import multiprocessing
import pathlib
import random
import re
import sys

MAX_PATH = 16
STASH_ENTRIES = 8
HASH_PKG = pathlib.Path(__file__).resolve().parents[3] / "rtl/lookup/ut_lookup_hash_pkg.sv"


def read_matrices(path):
    text = path.read_text(encoding="ascii")
    match = re.search(r"HASH_BITS\s*=\s*(\d+)\s*;", text)
    if not match:
        raise SystemExit(f"no HASH_BITS in {path}")
    bits = int(match.group(1))
    rows = [int(value, 16) for value in re.findall(r"32'h([0-9a-fA-F]{8})", text)]
    if len(rows) != 2 * bits:
        raise SystemExit(f"expected {2 * bits} matrix rows in {path}, found {len(rows)}")
    return bits, [rows[:bits], rows[bits:]]


def parity(value):
    return bin(value).count("1") & 1


def byte_tables(rows):
    """The hash is linear, so a key's index is the XOR of its four bytes' indexes."""
    tables = []
    for byte in range(4):
        table = []
        for value in range(256):
            key = value << (8 * byte)
            table.append(sum(parity(key & row) << j for j, row in enumerate(rows)))
        tables.append(table)
    return tables


class Table:
    def __init__(self, bits, matrices):
        depth = 1 << bits
        self.ways = [[None] * depth, [None] * depth]
        self.stash = [None] * STASH_ENTRIES
        self.tables = [byte_tables(rows) for rows in matrices]
        self.longest_path = 0
        self.stash_inserts = 0
        self.replays = 0

    def index(self, way, key):
        t = self.tables[way]
        return t[0][key & 255] ^ t[1][key >> 8 & 255] ^ t[2][key >> 16 & 255] ^ t[3][key >> 24]

    def search(self, key, start):
        """Entry i of a path sits in way start ^ (i & 1); the first is the key's own."""
        path = [self.index(start, key)]
        occupant = self.ways[start][path[0]]
        for length in range(1, MAX_PATH):
            way = start ^ (length & 1)
            path.append(self.index(way, occupant[0]))
            entry = self.ways[way][path[-1]]
            if entry is None:
                return path
            occupant = entry
        return None

    def place(self, entry):
        """Put an entry in a way, directly or along a cuckoo path."""
        key = entry[0]
        for way in (0, 1):
            index = self.index(way, key)
            if self.ways[way][index] is None:
                self.ways[way][index] = entry
                return True
        for start in (0, 1):
            path = self.search(key, start)
            if path is None:
                continue
            for move in range(len(path) - 1, 0, -1):
                source = self.ways[start ^ ((move - 1) & 1)][path[move - 1]]
                self.ways[start ^ (move & 1)][path[move]] = source
            self.ways[start][path[0]] = entry
            self.longest_path = max(self.longest_path, len(path) - 1)
            return True
        return False

    def find(self, key):
        for way in (0, 1):
            entry = self.ways[way][self.index(way, key)]
            if entry is not None and entry[0] == key:
                return entry
        for entry in self.stash:
            if entry is not None and entry[0] == key:
                return entry
        return None

    def insert(self, key, slot):
        if self.find(key) is not None:
            return "DUPLICATE"
        if self.place((key, slot)):
            return "OK"
        for i, entry in enumerate(self.stash):
            if entry is None:
                self.stash[i] = (key, slot)
                self.stash_inserts += 1
                return "OK"
        return "FULL"

    def delete(self, key):
        for way in (0, 1):
            index = self.index(way, key)
            entry = self.ways[way][index]
            if entry is not None and entry[0] == key:
                self.ways[way][index] = None
                self.replay()
                return "OK"
        for i, entry in enumerate(self.stash):
            if entry is not None and entry[0] == key:
                self.stash[i] = None
                return "OK"
        return "ABSENT"

    def replay(self):
        """A freed entry may give a stashed key a place, directly or on a path."""
        for i, entry in enumerate(self.stash):
            if entry is not None:
                self.replays += 1
                if self.place(entry):
                    self.stash[i] = None

    def stash_count(self):
        return sum(entry is not None for entry in self.stash)

    def keys(self):
        found = [e for way in self.ways for e in way if e is not None]
        return found + [e for e in self.stash if e is not None]


def run_key_set(job):
    seed, keys, replacements, bits, matrices = job
    rng = random.Random(seed)
    table = Table(bits, matrices)
    slots = []
    present = set()
    stash_peak = 0
    while len(slots) < keys:
        key = rng.getrandbits(32)
        if key in present:
            continue
        result = table.insert(key, len(slots))
        if result != "OK":
            return seed, f"fill insert {len(slots)} gave {result}", 0, stash_peak, table
        present.add(key)
        slots.append(key)
        stash_peak = max(stash_peak, table.stash_count())

    done = 0
    for done in range(1, replacements + 1):
        slot = rng.randrange(keys)
        result = table.delete(slots[slot])
        if result != "OK":
            return seed, f"delete gave {result}", done, stash_peak, table
        present.discard(slots[slot])
        key = rng.getrandbits(32)
        while key in present:
            key = rng.getrandbits(32)
        result = table.insert(key, slot)
        if result != "OK":
            return seed, f"insert gave {result} with {len(present)} keys", done, stash_peak, table
        present.add(key)
        slots[slot] = key
        stash_peak = max(stash_peak, table.stash_count())

    stored = table.keys()
    if sorted(stored) != sorted((key, slot) for slot, key in enumerate(slots)):
        return seed, "table contents differ from the key list", done, stash_peak, table
    return seed, None, done, stash_peak, table


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sets", type=int, default=100)
    parser.add_argument("--replacements", type=int, default=100_000)
    parser.add_argument("--keys", type=int, default=1024)
    parser.add_argument("--first-seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--pkg", type=pathlib.Path, default=HASH_PKG)
    args = parser.parse_args()

    bits, matrices = read_matrices(args.pkg)
    jobs = [
        (seed, args.keys, args.replacements, bits, matrices)
        for seed in range(args.first_seed, args.first_seed + args.sets)
    ]
    failures = 0
    total = 0
    stash_peak = 0
    stash_inserts = 0
    replays = 0
    longest_path = 0
    with multiprocessing.Pool(args.jobs) as pool:
        for seed, error, done, peak, table in pool.imap_unordered(run_key_set, jobs):
            total += done
            stash_peak = max(stash_peak, peak)
            stash_inserts += table.stash_inserts
            replays += table.replays
            longest_path = max(longest_path, table.longest_path)
            if error is not None:
                failures += 1
                print(f"key set {seed}: {error} after {done} replacements")
    print(
        f"{args.sets} key sets of {args.keys} keys, {total} replacements, "
        f"{2 << bits} way entries: {failures} key sets failed"
    )
    print(
        f"stash peak {stash_peak}, stash inserts {stash_inserts}, "
        f"replays {replays}, longest path {longest_path} moves"
    )
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

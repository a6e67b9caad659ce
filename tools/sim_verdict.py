#!/usr/bin/env python3
"""Classify a simulator log: build error, runtime failure, or clean."""

import re
import sys

# Poppy reports compile errors as "FILE:LINE: error: ..." and run-time
# failures ($error, $fatal, failed assertions) as "ERROR:" or "FATAL:" lines.
BUILD = re.compile(r"^\S+:\d+: error:", re.M)
RUNTIME = re.compile(r"^(ERROR|FATAL):|^\s*\d+ passed, [1-9]\d* failed", re.M)


def classify(text):
    if BUILD.search(text):
        return "build"
    if RUNTIME.search(text):
        return "runtime"
    return "clean"


if __name__ == "__main__":
    with open(sys.argv[1], errors="replace") as handle:
        print(classify(handle.read()))

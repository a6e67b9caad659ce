#!/usr/bin/env python3
"""Checks the model's estimator and weighted mids against Python and float64, then the log's tally."""
import argparse
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
MODEL = os.path.join(HERE, "..", "..", "model")

parser = argparse.ArgumentParser()
parser.add_argument("--dir", required=True)
args = parser.parse_args()

status = subprocess.call([sys.executable, os.path.join(MODEL, "ewma_check.py"), "check", "--dir",
                          args.dir])
status |= subprocess.call([sys.executable, os.path.join(MODEL, "wmid_check.py"),
                           os.path.join(args.dir, "wmid_out.txt")])

# The simulation's own tally must be present and clean
try:
    with open(os.path.join(args.dir, "sim.log")) as log:
        tally = re.findall(r"^(\d+) passed, (\d+) failed", log.read(), re.M)
except OSError as err:
    print("FAIL %s" % err)
    sys.exit(1)
if not tally:
    print("FAIL no tally in sim.log")
    sys.exit(1)
if int(tally[-1][1]) != 0 or int(tally[-1][0]) == 0:
    print("FAIL self-test tally %s passed, %s failed" % tally[-1])
    sys.exit(1)
sys.exit(1 if status else 0)

#!/usr/bin/env python3
"""Writes the estimator samples for the model's self-test."""
import os
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
SCRIPT = os.path.join(HERE, "..", "..", "model", "ewma_check.py")
sys.exit(subprocess.call([sys.executable, SCRIPT, "gen"] + sys.argv[1:]))

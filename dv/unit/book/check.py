#!/usr/bin/env python3
"""Hold the weighted mids of the book's pair updates to the exact size-weighted mid."""

import subprocess
import sys
from pathlib import Path

CHECKER = Path(__file__).resolve().parent.parent / "weight" / "check.py"

sys.exit(subprocess.call([sys.executable, str(CHECKER), "--mids-only", "--min-mid-rows", "1000"] +
                         sys.argv[1:]))

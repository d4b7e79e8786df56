#!/usr/bin/env python3
import subprocess
import sys
from pathlib import Path

CASES = {
    "smoke": "top_smoke_16qam",
    "smoke_default": "top_smoke_default_16qam",
    "accept16_default": "top_accept_default_16qam",
    "accept16": "top_accept_16qam",
    "gaps": "top_gaps_16qam",
    "gaps_default": "top_gaps_default_16qam",
    "reset": "top_reset_16qam",
    "reset_default": "top_reset_default_16qam",
    "seed_change": "top_seed_change_16qam",
    "tail_flush": "top_tail_flush_16qam",
    "tail_held": "top_tail_held_16qam",
}

root = Path(__file__).resolve().parents[3]
out = Path(sys.argv[1])
for name, case in CASES.items():
    command = [sys.executable, str(root / "dv/model/make_vectors.py"), case, str(out / name), "--lanes", "8"]
    if subprocess.call(command):
        sys.exit(1)

#!/usr/bin/env python3
import subprocess
import sys
from pathlib import Path

CASES = {
    "accept16": "qam16_impaired",
    "awgn": "qam16_awgn",
}

root = Path(__file__).resolve().parents[3]
out = Path(sys.argv[1])
for name, case in CASES.items():
    command = [sys.executable, str(root / "dv/model/make_vectors.py"), case, str(out / name), "--lanes", "128"]
    if subprocess.call(command):
        sys.exit(1)

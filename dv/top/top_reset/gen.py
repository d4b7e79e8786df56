#!/usr/bin/env python3
import subprocess
import sys
from pathlib import Path

root = Path(__file__).resolve().parents[3]
sys.exit(subprocess.call([sys.executable, str(root / "dv/model/make_vectors.py"), "top_reset_16qam", sys.argv[1], "--lanes", "8"]))

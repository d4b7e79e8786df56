#!/usr/bin/env python3
import sys
from pathlib import Path

root = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(root / "dv/model"))

import modes  # noqa: E402

CASES = [
    "fmt_16_64",
    "fmt_64_qpsk",
    "fmt_qpsk_16",
    "p_32_64",
    "p_64_32",
    "p_64_128",
    "p_128_64",
    "p_32_128",
    "p_128_32",
    "p_tx_late1",
    "p_tx_late2",
    "p_commit_loss",
    "s_double",
    "s_halve",
    "s_double_gaps",
    "s_halve_gaps",
    "b16_on",
    "b16_off",
    "narrow_on",
    "narrow_off",
    "m_16_48",
    "m_48_16",
    "m_after_lock",
    "joint_on",
    "joint_off",
    "c_freeze",
    "c_load",
    "m_load",
    "m_load_both",
    "s_load_c",
    "s_load_skew",
    "s_halve_load",
    "carry_commit_dropped",
    "carry_commit_accepted",
    "load_abandon",
    "skew_freeze",
    "skew_load",
    "llr_scale",
    "c_saturate",
    "skew_saturate",
    "c_saturate_level",
    "skew_saturate_level",
    "skew_saturate_20db",
    "skew_saturate_level_20db",
    "lock_imbalance",
]

out = Path(sys.argv[1])
only = set(sys.argv[2:])
for name in CASES:
    if only and name not in only:
        continue
    meta = modes.build(f"top_modes_{name}", out / name, 8)
    print(name, " ".join(f"{key}={value}" for key, value in meta.items()), flush=True)

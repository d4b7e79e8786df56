#!/usr/bin/env python3
import subprocess
import sys
from pathlib import Path

root = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(root / "dv/model"))

import ber  # noqa: E402
import channel  # noqa: E402
import float_model  # noqa: E402
import tx  # noqa: E402

LANES = 128

# acceptance limits on the errors of the unerased data slots
CASES = {
    "accept16": ("qam16_impaired", "model", 1.2),
    "awgn": ("qam16_awgn", "closed_form", 1.1),
}


def read_rows(path):
    with open(path) as handle:
        return [int(line, 16) for line in handle if line.strip()]


def counted_bits(folder, bits_per_symbol):
    masks = read_rows(folder / "tx_mask.hex")
    users = read_rows(folder / "out_user.hex")
    slots = 0
    for mask, user in zip(masks, users):
        for slot in range(2 * LANES):
            if (mask >> slot) & 1 and not (user >> (2 * slot + 1)) & 1:
                slots += 1
    return slots * bits_per_symbol


out = Path(sys.argv[1])
for name, (case_name, reference, ratio) in CASES.items():
    folder = out / name
    command = [sys.executable, str(root / "dv/model/make_vectors.py"), case_name, str(folder), "--lanes", str(LANES)]
    if subprocess.call(command):
        sys.exit(1)

    case = channel.Case.load(case_name, lanes=LANES)
    if reference == "model":
        settings = float_model.Settings(**case.model)
        rate, _ = ber.model_ber(case, case.snr_db, settings, skip=1)
    else:
        rate = ber.closed_form(case.fmt, case.snr_db)
    bits = counted_bits(folder, 2 * tx.bits_per_dim(case.fmt))
    limit = int(ratio * rate * bits)
    print(f"{name}: reference BER {rate:.4e} ({reference}), {bits} counted bits, limit {limit} errors")
    with open(folder / "meta.txt", "a") as handle:
        handle.write(f"ber_max_errors {limit}\n")

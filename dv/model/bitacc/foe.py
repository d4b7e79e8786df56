import numpy as np

from .cordic import angle
from .fixed import PHASE_MOD, rnd, sat, sincos, wrap
from .fsync import quarters, turn

LIMIT = 40960


def clamp(value):
    return max(-LIMIT, min(LIMIT, value))


def head_product(head, state):
    """Zf of one head: head (POLS, 4, 2) raw symbols, state the sub-block LFSR state."""
    k = quarters(state, 4)
    total = np.zeros(2, dtype=np.int64)
    for n in range(3):
        for pol in range(2):
            a = head[pol, n]
            b = head[pol, n + 1]
            product = np.array([b[0] * a[0] + b[1] * a[1], b[1] * a[0] - b[0] * a[1]])
            total += turn(product, (k[n, pol] - k[n + 1, pol]) % 4)
    return total


def derotate(symbols, phase):
    cos_t, sin_t = sincos(phase)
    x = symbols[..., 0]
    y = symbols[..., 1]
    return np.stack([sat(rnd(x * cos_t + y * sin_t, 11), 10), sat(rnd(y * cos_t - x * sin_t, 11), 10)], axis=-1)


def run(records, symbols, lanes, s_max):
    """Walks the aligned beats in order and fills phase, word, foe_delta and the de-rotated data of valid beats.

    symbols: (POLS, M, 2) raw stream."""
    word = 0
    base = 0
    previous_word = 0
    acc = np.zeros(2, dtype=np.int64)
    heads = 0
    copy = None
    acquire = False
    tracked = False
    tracked_cfg = None
    for record in records:
        if record["abandon"]:
            tracked = False
        if not record["valid"]:
            continue
        cfg = record["cfg"]
        if record["hit"]:
            base = 0
            acc[:] = 0
            heads = 0
            copy = None
            acquire = True
            tracked = False
        if record["beat"] == 0:
            if copy is not None and copy[1] > 0:
                a = int(angle(copy[0][0], copy[0][1], 20))
                a = a - PHASE_MOD if a >= PHASE_MOD // 2 else a
                if acquire:
                    word = clamp(a)
                elif tracked and tracked_cfg.foe_track:
                    word = clamp(word + int(rnd(wrap(a - word, 21), tracked_cfg.foe_shift)))

            # acquisition keeps every head from the hit to the end of the first tracked superframe
            if acquire and tracked:
                acquire = False
            if not acquire:
                acc[:] = 0
                heads = 0
            copy = None
            tracked = record["sof"]
            tracked_cfg = cfg
        if record["beat"] in (s_max // 2 - 48, s_max - 48):
            copy = (acc.copy(), heads)

        raw = symbols[:, record["start"]:record["start"] + lanes]
        if record["sb_first"]:
            record["head"] = raw[:, :4].copy()
            acc += head_product(raw[:, :4], record["sb_lfsr"])
            heads += 1
        record["phase"] = base
        record["freq"] = word
        if record["sof"]:
            record["foe_delta"] = word - previous_word
        record["data"] = derotate(raw, (base + np.arange(lanes) * word) % PHASE_MOD)
        base = (base + lanes * word) % PHASE_MOD
        previous_word = word

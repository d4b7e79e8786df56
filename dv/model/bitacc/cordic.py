import numpy as np

from .fixed import PHASE_MOD, round_half_up

ALPHA = round_half_up(2**24 * np.arctan(2.0 ** -np.arange(24)) / (2 * np.pi))


def angle(x, y, iterations=18):
    """Vectoring CORDIC: atan2(y, x) in units of 2^-20 turn, modulo 2^20."""
    x0 = 4 * np.asarray(x, dtype=np.int64)
    y0 = 4 * np.asarray(y, dtype=np.int64)
    right = x0 >= 0
    upper = y0 >= 0
    x = np.where(right, x0, np.where(upper, y0, -y0))
    y = np.where(right, y0, np.where(upper, -x0, x0))
    a = np.where(right, 8, np.where(upper, (1 << 22) + 8, 3 * (1 << 22) + 8)).astype(np.int64)
    for i in range(iterations):
        up = y >= 0
        x, y = np.where(up, x + (y >> i), x - (y >> i)), np.where(up, y - (x >> i), y + (x >> i))
        a = np.where(up, a + ALPHA[i], a - ALPHA[i])
    return (a >> 4) % PHASE_MOD

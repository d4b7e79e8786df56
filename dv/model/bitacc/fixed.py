from dataclasses import dataclass, field, replace

import numpy as np

POLS = 2
HEAD_PILOTS = 4
# pair test of the head pilots, turned back by (freq >>> 7) / 1304 radians, 2^20 / (2 pi 2^7) = 1303.8
HEAD_TURN_SHIFT = 7
HEAD_TURN_GAIN = 1304
HEAD_PAIR_SHIFT = 10
LFSR_MASK = 0x7FFF
PHASE_W = 20
PHASE_MOD = 1 << PHASE_W
FREQ_W = 18
PQ_W = 12
C_W = 16
C_FRAC = 14
LLR_W = 6
LLR_N = 6

GRID_SHIFT = (6, 5, 4)
BITS_PER_DIM = (1, 2, 3)
OUTER_LEVEL = (1, 3, 7)
P_LENGTH = (32, 64, 128)


def rnd(x, s):
    if s == 0:
        return np.asarray(x, dtype=np.int64)
    return (np.asarray(x, dtype=np.int64) + (1 << (s - 1))) >> s


def sat(x, w):
    return np.clip(np.asarray(x, dtype=np.int64), -(1 << (w - 1)), (1 << (w - 1)) - 1)


def wrap(x, w):
    x = np.asarray(x, dtype=np.int64) & ((1 << w) - 1)
    return x - ((x >> (w - 1)) << w)


def round_half_up(x):
    return np.floor(np.asarray(x, dtype=np.float64) + 0.5).astype(np.int64)


def slicer(z, fmt):
    g = GRID_SHIFT[fmt]
    limit = ((1 << BITS_PER_DIM[fmt]) - 1) << g
    d = (2 * (np.asarray(z, dtype=np.int64) >> (g + 1)) + 1) << g
    return np.clip(d, -limit, limit)


# sine and cosine table of the datapath chapter
_TABLE_ANGLE = 2 * np.pi * np.arange(1024) / 1024
COS_TABLE = np.minimum(2047, round_half_up(2048 * np.cos(_TABLE_ANGLE)))
SIN_TABLE = np.minimum(2047, round_half_up(2048 * np.sin(_TABLE_ANGLE)))


def table_index(phase):
    return ((np.asarray(phase, dtype=np.int64) + 512) >> 10) & 1023


def sincos(phase):
    index = table_index(phase)
    return COS_TABLE[index], SIN_TABLE[index]


# pilot lfsr, x^15 + x^14 + 1


def lfsr_step(state):
    return ((state << 1) & LFSR_MASK) | (((state >> 14) ^ (state >> 13)) & 1)


def lfsr_run(state, steps):
    bits = np.empty(steps, dtype=np.int64)
    for index in range(steps):
        state = lfsr_step(state)
        bits[index] = state & 1
    return bits, state


def pilot_positions(s, p):
    n = np.arange(s)
    return (n < HEAD_PILOTS) | ((n % p == 0) & (n > 0))


def gray(level_index):
    return level_index ^ (level_index >> 1)


def component_bits(level_index, m):
    code = gray(np.asarray(level_index, dtype=np.int64))
    return np.stack([(code >> (m - 1 - position)) & 1 for position in range(m)], axis=-1)


@dataclass
class Config:
    fmt: int = 1
    s_half: int = 0
    p_sel: int = 1
    seed: int = 0x7FFF
    sync_k: int = 4
    sync_l: int = 8
    hunt_thr: int = 104
    check_thr: int = 96
    foe_track: int = 1
    foe_shift: int = 4
    pll_kp: int = 4
    pll_ki: int = 10
    pll_joint: int = 0
    bps_m: int = 32
    bps_b16: int = 0
    bps_narrow: int = 0
    iq_mu: int = 8
    iq_freeze: tuple = (0, 0)
    iq_load: int = 0
    iq_c: tuple = ((0x4000, 0, 0, 0x4000), (0x4000, 0, 0, 0x4000))
    skew_mu: int = 10
    skew_freeze: int = 0
    skew_load: int = 0
    skew_taps: tuple = field(default_factory=lambda: tuple(tuple(tuple(1024 if n == 3 else 0 for n in range(7))
                                                                 for dim in range(2)) for pol in range(2)))
    llr_scale: int = 64
    noise_default: int = 0x0400

    def copy(self, **changes):
        return replace(self, **changes)

    def s(self, s_max):
        return s_max // 2 if self.s_half else s_max

    @property
    def p(self):
        return P_LENGTH[self.p_sel]

    @property
    def g(self):
        return GRID_SHIFT[self.fmt]

    @property
    def m(self):
        return BITS_PER_DIM[self.fmt]

    @property
    def outer(self):
        return OUTER_LEVEL[self.fmt]


def signed_field(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value

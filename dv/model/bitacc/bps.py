from dataclasses import dataclass, replace

import numpy as np

from .fixed import BITS_PER_DIM, GRID_SHIFT, PQ_W, rnd, round_half_up, sat


@dataclass(frozen=True)
class Widths:
    """Arithmetic of the test phases. None in test_frac keeps p' and q' at full input resolution."""
    test_frac: int | None = 4
    test_w: int | None = 9
    coef_frac: int = 8
    err_frac: int = 4
    err_w: int = 5
    dist_frac: int = 4
    dist_w: int = 6
    narrow_dist_w: int = 5

    def copy(self, **changes):
        return replace(self, **changes)

    def sum_w(self, m_max=48):
        return int(m_max * ((1 << self.dist_w) - 1)).bit_length()


WIDTHS = Widths()

# misfit of the winning phase: the least window sum with the low bits dropped, saturated to 7 bits
FIT_SHIFT = 3
FIT_MAX = 127

_K = np.arange(64)
COS_COEF = round_half_up(1024 * np.cos(_K * np.pi / 256))
SIN_COEF = round_half_up(1024 * np.sin(_K * np.pi / 256))


def coefficients(k, frac=10):
    """COS(k) and SIN(k), rounded from 10 to frac fraction bits for the tests."""
    k = np.asarray(k, dtype=np.int64)
    cos_k, sin_k = rnd(COS_COEF[np.abs(k)], 10 - frac), rnd(SIN_COEF[np.abs(k)], 10 - frac)
    return cos_k, np.sign(k) * sin_k


def test_phases(b16, narrow):
    count = 16 if b16 else 32
    shift = (2 if not narrow else 1) if b16 else (1 if not narrow else 0)
    return (2 * np.arange(count) - count + 1) << shift


def negate(x):
    return sat(-x, PQ_W)


def quarter_turn(p, q, turns):
    # turns by k: (p, q) -> (q, -p), (-p, -q), (-q, p), saturating negation
    turns = np.asarray(turns)[..., None] & 3
    out_p = np.select([turns == 0, turns == 1, turns == 2], [p, q, negate(p)], negate(q))
    out_q = np.select([turns == 0, turns == 1, turns == 2], [q, negate(p), negate(q)], p)
    return out_p, out_q


def test_input(x, fmt, widths=WIDTHS):
    """p' or q' as the test rotations see it, with its own grid shift."""
    g = GRID_SHIFT[fmt]
    if widths.test_frac is None:
        return np.asarray(x, dtype=np.int64), g
    x = rnd(x, g - widths.test_frac)
    if widths.test_w is not None:
        x = sat(x, widths.test_w)
    return x, widths.test_frac


def distances(p, q, k, fmt, widths=WIDTHS, narrow=0):
    p, g = test_input(p, fmt, widths)
    q, _ = test_input(q, fmt, widths)
    cos_k, sin_k = coefficients(k, widths.coef_frac)
    cos_k = cos_k.reshape((-1,) + (1,) * p.ndim)
    sin_k = sin_k.reshape((-1,) + (1,) * p.ndim)
    z = rnd(cos_k * p + sin_k * q, widths.coef_frac)
    limit = ((1 << BITS_PER_DIM[fmt]) - 1) << g
    d = np.clip((2 * (z >> (g + 1)) + 1) << g, -limit, limit)
    a = np.minimum((1 << widths.err_w) - 1, rnd(np.abs(z - d), g - widths.err_frac))
    square = a[..., 0] ** 2 + a[..., 1] ** 2
    limit = (1 << (widths.narrow_dist_w if narrow else widths.dist_w)) - 1
    return np.minimum(limit, rnd(square, 2 * widths.err_frac - widths.dist_frac))


def window_sums(d, m):
    s = d.shape[-1]
    padded = np.concatenate([np.zeros(d.shape[:-1] + (1,), np.int64), np.cumsum(d, axis=-1)], axis=-1)
    j = np.arange(s)
    low = np.maximum(0, j - m // 2)
    high = np.minimum(s - 1, j + m // 2 - 1)
    return padded[..., high + 1] - padded[..., low]


def angle(best, unwrap, cfg):
    """(k* + 128 m) mod 512 of every output symbol, the phase the lane turned it by in units of pi/256."""
    k = test_phases(cfg.bps_b16, cfg.bps_narrow)
    return (k[best] + 128 * np.asarray(unwrap)) % 512


def run(p, q, cfg, widths=WIDTHS, with_fit=False):
    """p, q: (..., S, 2) lane pairs of one superframe, S along the symbol axis; returns p'', q'' and the decisions,
    and with with_fit the misfit of every symbol as well."""
    k = test_phases(cfg.bps_b16, cfg.bps_narrow)
    count = k.size
    d = distances(p, q, k, cfg.fmt, widths, cfg.bps_narrow)
    sums = window_sums(d, cfg.bps_m)
    best = np.argmin(sums, axis=0)

    if cfg.bps_narrow:
        unwrap = np.zeros_like(best)
    else:
        delta = np.diff(best, axis=-1)
        step = np.where(delta > count // 2, -1, np.where(delta < -(count // 2), 1, 0))
        unwrap = np.concatenate([np.zeros(best.shape[:-1] + (1,), np.int64), np.cumsum(step, axis=-1)], axis=-1) & 3

    cos_k, sin_k = coefficients(k[best])
    cos_k = cos_k[..., None]
    sin_k = sin_k[..., None]
    u = sat(rnd(cos_k * p + sin_k * q, 10), PQ_W)
    v = sat(rnd(cos_k * q - sin_k * p, 10), PQ_W)
    out_p, out_q = quarter_turn(u, v, unwrap)
    if with_fit:
        return out_p, out_q, best, unwrap, np.minimum(FIT_MAX, sums.min(axis=0) >> FIT_SHIFT)
    return out_p, out_q, best, unwrap

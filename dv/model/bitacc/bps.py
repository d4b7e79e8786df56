import numpy as np

from .fixed import GRID_SHIFT, PQ_W, rnd, round_half_up, sat, slicer

_K = np.arange(64)
COS_COEF = round_half_up(1024 * np.cos(_K * np.pi / 256))
SIN_COEF = round_half_up(1024 * np.sin(_K * np.pi / 256))


def coefficients(k):
    k = np.asarray(k, dtype=np.int64)
    return COS_COEF[np.abs(k)], np.sign(k) * SIN_COEF[np.abs(k)]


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


def distances(p, q, k, fmt):
    g = GRID_SHIFT[fmt]
    cos_k, sin_k = coefficients(k)
    cos_k = cos_k.reshape((-1,) + (1,) * p.ndim)
    sin_k = sin_k.reshape((-1,) + (1,) * p.ndim)
    z = rnd(cos_k * p + sin_k * q, 10)
    a = np.minimum(31, rnd(np.abs(z - slicer(z, fmt)), g - 4))
    return np.minimum(31, rnd(a[..., 0] ** 2 + a[..., 1] ** 2, 4))


def window_sums(d, m):
    s = d.shape[-1]
    padded = np.concatenate([np.zeros(d.shape[:-1] + (1,), np.int64), np.cumsum(d, axis=-1)], axis=-1)
    j = np.arange(s)
    low = np.maximum(0, j - m // 2)
    high = np.minimum(s - 1, j + m // 2 - 1)
    return padded[..., high + 1] - padded[..., low]


def run(p, q, cfg):
    """p, q: (..., S, 2) lane pairs of one superframe, S along the symbol axis; returns p'', q'' and the decisions."""
    k = test_phases(cfg.bps_b16, cfg.bps_narrow)
    count = k.size
    d = distances(p, q, k, cfg.fmt)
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
    return out_p, out_q, best, unwrap

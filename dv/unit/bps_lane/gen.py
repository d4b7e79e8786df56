#!/usr/bin/env python3
"""Stimulus and expected output for the BPS lane testbench, from the lds_bps unit chapter."""

import math
import os
import sys

import numpy as np

LANES = 2
POLS = 2
S_MAX = 512
PQ_W = 12
M_MAX = 48
HALF_SPLIT = 8

TEST_FRAC = 4
TEST_W = 9
ERR_MAX = 31
DIST_SHIFT = 4
DIST_MAX = 63
NARROW_DIST_MAX = 31
FIT_SHIFT = 3
FIT_MAX = 127

GRID = {0: 6, 1: 5, 2: 4}
BITS = {0: 1, 1: 2, 2: 3}


def rnd(x, s):
    if s == 0:
        return x
    return (x + (1 << (s - 1))) >> s


def sat(x, w):
    lo = -(1 << (w - 1))
    hi = (1 << (w - 1)) - 1
    return np.clip(x, lo, hi)


def coef(k):
    k = int(k)
    mag = abs(k)
    c = math.floor(1024 * math.cos(mag * math.pi / 256) + 0.5)
    s = math.floor(1024 * math.sin(mag * math.pi / 256) + 0.5)
    return c, (s if k >= 0 else -s)


def phase_index(b, phases, narrow):
    if phases == 32:
        h = 0 if narrow else 1
    else:
        h = 1 if narrow else 2
    return (2 * b - phases + 1) << h


def slicer(z, fmt):
    g = GRID[fmt]
    lim = ((1 << BITS[fmt]) - 1) << g
    d = ((z >> (g + 1)) * 2 + 1) << g
    return np.clip(d, -lim, lim)


def test_grid(x, fmt):
    """p' or q' on the test grid of 16 steps per grid unit, saturated to 9 bits."""
    return sat(rnd(x, GRID[fmt] - TEST_FRAC), TEST_W)


def distances(p, q, fmt, phases, narrow):
    """p, q: int arrays (S, 2) of (I, Q). Returns (phases, S) distances."""
    tp = test_grid(p, fmt)
    tq = test_grid(q, fmt)
    lim = ((1 << BITS[fmt]) - 1) << TEST_FRAC
    out = np.zeros((phases, p.shape[0]), dtype=np.int64)
    for b in range(phases):
        c, s = coef(phase_index(b, phases, narrow))
        c8 = rnd(c, 2)
        s8 = -rnd(-s, 2) if s < 0 else rnd(s, 2)
        z = rnd(c8 * tp + s8 * tq, 8)
        d = np.clip(((z >> (TEST_FRAC + 1)) * 2 + 1) << TEST_FRAC, -lim, lim)
        a = np.minimum(ERR_MAX, np.abs(z - d))
        out[b] = np.minimum(NARROW_DIST_MAX if narrow else DIST_MAX, rnd(a[:, 0] ** 2 + a[:, 1] ** 2, DIST_SHIFT))
    return out


def neg(x):
    return sat(-x, PQ_W)


def bps_subblock(p, q, fmt, phases, narrow, m_len):
    """One sub-block of one lane: returns p'' and q'' as (S, 2) arrays, the turned phase (k* + 128 m) mod 512 of
    every symbol and its misfit, the least window sum with FIT_SHIFT bits dropped and saturated."""
    n = p.shape[0]
    dist = distances(p, q, fmt, phases, narrow)
    csum = np.concatenate([np.zeros((phases, 1), dtype=np.int64), np.cumsum(dist, axis=1)], axis=1)
    out_p = np.zeros_like(p)
    out_q = np.zeros_like(q)
    angle = np.zeros(n, dtype=np.int64)
    fit = np.zeros(n, dtype=np.int64)
    turn = 0
    prev = 0
    for j in range(n):
        lo = max(0, j - m_len // 2)
        hi = min(n - 1, j + m_len // 2 - 1)
        sums = csum[:, hi + 1] - csum[:, lo]
        best = int(np.argmin(sums))
        fit[j] = min(FIT_MAX, int(sums[best]) >> FIT_SHIFT)
        if j == 0 or narrow:
            turn = 0
        else:
            delta = best - prev
            if delta > phases // 2:
                turn = (turn - 1) % 4
            elif delta < -(phases // 2):
                turn = (turn + 1) % 4
        prev = best
        c, s = coef(phase_index(best, phases, narrow))
        u = sat(rnd(c * p[j] + s * q[j], 10), PQ_W)
        v = sat(rnd(c * q[j] - s * p[j], 10), PQ_W)
        if turn == 0:
            pp, qq = u, v
        elif turn == 1:
            pp, qq = v, neg(u)
        elif turn == 2:
            pp, qq = neg(u), neg(v)
        else:
            pp, qq = neg(v), u
        out_p[j] = pp
        out_q[j] = qq
        angle[j] = (phase_index(best, phases, narrow) + 128 * turn) % 512
    return out_p, out_q, angle, fit


def make_lane(rng, n, fmt, kind):
    """p' and q' of one lane, as (S, 2) int arrays."""
    if kind == "random":
        p = rng.integers(-2048, 2048, size=(n, 2))
        q = rng.integers(-2048, 2048, size=(n, 2))
        return p, q
    g = GRID[fmt]
    levels = np.arange(-(1 << BITS[fmt]) + 1, (1 << BITS[fmt]), 2)
    sym = rng.choice(levels, size=n) + 1j * rng.choice(levels, size=n)
    step = {"walk": 0.06, "slow": 0.004, "clean": 0.0}[kind]
    theta = rng.uniform(-math.pi, math.pi) + np.cumsum(rng.normal(0, step, n))
    noise = 0.0 if kind == "clean" else 0.18
    y = sym * np.exp(1j * theta) + noise * (rng.normal(size=n) + 1j * rng.normal(size=n))
    y = y * (1 << g)
    c00, c01, c11 = 1.0 + rng.uniform(-0.1, 0.1), rng.uniform(-0.1, 0.1), 1.0 + rng.uniform(-0.1, 0.1)
    if kind == "clean":
        c00, c01, c11 = 1.0, 0.0, 1.0

    def apply_c(v):
        return (c00 * v.real + c01 * v.imag) + 1j * (c01 * v.real + c11 * v.imag)

    pc = apply_c(y)
    qc = apply_c(1j * y)
    p = np.stack([np.round(pc.real), np.round(pc.imag)], axis=1).astype(np.int64)
    q = np.stack([np.round(qc.real), np.round(qc.imag)], axis=1).astype(np.int64)
    return sat(p, PQ_W), sat(q, PQ_W)


def pack_pq(p_rows, q_rows):
    """p_rows[pol][lane], q_rows[pol][lane]: (I, Q) pairs. Returns lanes_pq_t as an int."""
    word = 0
    shift = 0
    for pol in range(POLS):
        for lane in range(LANES):
            for value in (p_rows[pol][lane][0], p_rows[pol][lane][1], q_rows[pol][lane][0], q_rows[pol][lane][1]):
                word |= (int(value) & 0xFFF) << shift
                shift += PQ_W
    return word


PQ_BITS = POLS * LANES * 4 * PQ_W
ANGLE_W = 9
ANGLE_BITS = POLS * LANES * ANGLE_W
FIT_W = 7
FIT_BITS = POLS * LANES * FIT_W


def pack_angle(rows, width=ANGLE_W):
    """rows[pol][lane]: turned phase or misfit. Returns angles_t or fits_t as an int."""
    word = 0
    for pol in range(POLS):
        for lane in range(LANES):
            word |= int(rows[pol][lane]) << (width * (pol * LANES + lane))
    return word


def pack_in(valid, first, last, j, buf, fmt, b16, narrow, m_len, s_half, seed, pq, reset=0):
    word = pq
    shift = PQ_BITS
    for value, width in ((seed, 15), (s_half, 1), (m_len, 6), (narrow, 1), (b16, 1), (fmt, 2), (buf, 1),
                         (j, 9), (last, 1), (first, 1), (valid, 1), (reset, 1)):
        word |= (int(value) & ((1 << width) - 1)) << shift
        shift += width
    return word


IN_BITS = PQ_BITS + 15 + 1 + 6 + 1 + 1 + 2 + 1 + 9 + 1 + 1 + 1 + 1
LATENCY = 35
RESET_CYCLES = 3

# superframe lists per case: (fmt, b16, narrow, m, s_half, kind, gap before[, reset after this many symbols])
CASES = {
    "reset": [
        (1, 0, 0, 32, 1, "walk", 0),
        (1, 0, 1, 32, 1, "walk", 0, 150),
        (2, 1, 0, 48, 1, "walk", 2, 60),
        (1, 0, 0, 16, 1, "walk", 0),
        (0, 0, 1, 16, 1, "slow", 0),
    ],
    "wide32": [
        (1, 0, 0, 48, 1, "walk", 3),
        (1, 0, 0, 48, 1, "walk", 0),
        (2, 0, 0, 48, 1, "slow", 0),
        (0, 0, 0, 48, 0, "walk", 7),
    ],
    "narrow16": [
        (1, 1, 1, 16, 1, "slow", 0),
        (1, 1, 1, 16, 1, "walk", 0),
        (2, 1, 1, 16, 1, "clean", 5),
        (0, 1, 1, 16, 1, "clean", 0),
    ],
    "seam": [
        (1, 0, 1, 32, 1, "slow", 0),
        (1, 1, 0, 32, 1, "walk", 0),
        (2, 0, 0, 32, 1, "walk", 0),
        (0, 1, 1, 32, 1, "random", 0),
        (1, 0, 1, 32, 1, "random", 1),
        (1, 1, 1, 32, 1, "walk", 0),
    ],
    "mchange": [
        (1, 0, 1, 48, 1, "slow", 0),
        (1, 0, 1, 48, 1, "walk", 0),
        (1, 0, 0, 16, 1, "walk", 300),
        (2, 1, 0, 16, 1, "slow", 0),
        (0, 0, 1, 32, 1, "walk", 260),
        (1, 1, 0, 48, 0, "walk", 520),
        (1, 0, 0, 48, 1, "random", 0),
    ],
}


def build_case(name, plan, outdir):
    rng = np.random.default_rng(sum(map(ord, name)) * 7919)
    in_lines = []
    exp_lines = []
    angle_lines = []
    fit_lines = []
    seed = 1
    buf = 0
    for fmt, b16, narrow, m_len, s_half, kind, gap, *cut in plan:
        for _ in range(gap):
            in_lines.append(pack_in(0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0))
        n = S_MAX // 2 if s_half else S_MAX
        phases = 16 if b16 else 32
        lanes_in = [[make_lane(rng, n, fmt, kind) for _ in range(LANES)] for _ in range(POLS)]
        lanes_out = [[bps_subblock(p, q, fmt, phases, narrow, m_len) for (p, q) in pol] for pol in lanes_in]
        seed = (seed * 5 + 3) & 0x7FFF or 1
        sent = cut[0] if cut else n
        for j in range(sent):
            pq = pack_pq([[lanes_in[pol][lane][0][j] for lane in range(LANES)] for pol in range(POLS)],
                         [[lanes_in[pol][lane][1][j] for lane in range(LANES)] for pol in range(POLS)])
            in_lines.append(pack_in(1, j == 0, j == n - 1, j, buf, fmt, b16, narrow, m_len, s_half, seed, pq))
            out = pack_pq([[lanes_out[pol][lane][0][j] for lane in range(LANES)] for pol in range(POLS)],
                          [[lanes_out[pol][lane][1][j] for lane in range(LANES)] for pol in range(POLS)])
            if not cut or j < sent - LATENCY:
                exp_lines.append(out)
                angle_lines.append(pack_angle([[lanes_out[pol][lane][2][j] for lane in range(LANES)]
                                               for pol in range(POLS)]))
                fit_lines.append(pack_angle([[lanes_out[pol][lane][3][j] for lane in range(LANES)]
                                             for pol in range(POLS)], FIT_W))
        for _ in range(RESET_CYCLES if cut else 0):
            in_lines.append(pack_in(0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, reset=1))
        buf ^= 1
    digits_in = (IN_BITS + 3) // 4
    digits_out = (PQ_BITS + 3) // 4
    with open(os.path.join(outdir, name + "_in.hex"), "w") as f:
        f.writelines("%0*x\n" % (digits_in, w) for w in in_lines)
    with open(os.path.join(outdir, name + "_exp.hex"), "w") as f:
        f.writelines("%0*x\n" % (digits_out, w) for w in exp_lines)
    with open(os.path.join(outdir, name + "_ang.hex"), "w") as f:
        f.writelines("%0*x\n" % ((ANGLE_BITS + 3) // 4, w) for w in angle_lines)
    with open(os.path.join(outdir, name + "_fit.hex"), "w") as f:
        f.writelines("%0*x\n" % ((FIT_BITS + 3) // 4, w) for w in fit_lines)
    with open(os.path.join(outdir, name + "_len.txt"), "w") as f:
        f.write("%d %d\n" % (len(in_lines), len(exp_lines)))


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    for name, plan in CASES.items():
        build_case(name, plan, outdir)


if __name__ == "__main__":
    main()

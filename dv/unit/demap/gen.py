#!/usr/bin/env python3
"""Vectors for the demapper testbench, from the lds_demap chapter and the interface chapter."""

import os
import sys

import numpy as np

LANES = 8
S_MAX = 512
GRID = {0: 6, 1: 5, 2: 4}
BITS = {0: 1, 1: 2, 2: 3}
OUTER = {0: 1, 1: 3, 2: 7}
PERIOD = {0: 32, 1: 64, 2: 128}


def rnd(x, s):
    return x if s == 0 else (x + (1 << (s - 1))) >> s


def slicer(z, fmt):
    g = GRID[fmt]
    half = 1 << (BITS[fmt] - 1)
    level = max(-half, min(half - 1, z >> (g + 1)))
    return (2 * level + 1) << g


def metrics(z, fmt):
    """Exact max-log metrics D_j of one component, most significant label bit first."""
    m, g = BITS[fmt], GRID[fmt]
    levels = [(2 * l - (1 << m) + 1) << g for l in range(1 << m)]
    out = []
    for j in range(m):
        ones, zeros = [], []
        for l, a in enumerate(levels):
            bit = ((l ^ (l >> 1)) >> (m - 1 - j)) & 1
            (ones if bit else zeros).append((z - a) ** 2)
        out.append(min(ones) - min(zeros))
    return out


def scale(noise, llr_scale):
    en = noise.bit_length() - 1
    n_n = noise << (15 - en)
    if llr_scale == 0:
        return 0, 15
    el = llr_scale.bit_length() - 1
    l_n = llr_scale << (7 - el)
    return (l_n << 20) // n_n, en - el + 15


def lfsr_step(s):
    return ((s << 1) & 0x7FFF) | (((s >> 14) ^ (s >> 13)) & 1)


def pilots(s_len, p, seed):
    """Pilot flag and bits [pol][dim] of every natural-order symbol of a superframe."""
    total = s_len * LANES
    flag = np.zeros(total, dtype=int)
    bits = np.zeros((2, 2, total), dtype=int)
    state = seed
    for n in range(total):
        pos = n % s_len
        if pos < 4 or pos % p == 0:
            flag[n] = 1
            for pol in range(2):
                for dim in range(2):
                    state = lfsr_step(state)
                    bits[pol, dim, n] = state & 1
    return flag, bits


class DemapModel:
    def __init__(self):
        self.est_valid = [False, False]
        self.est = [0, 0]

    def superframe(self, z, erase, cfg):
        fmt = cfg["fmt"]
        s_len = S_MAX // 2 if cfg["s_half"] else S_MAX
        g, m, o = GRID[fmt], BITS[fmt], OUTER[fmt]
        flag, pbits = pilots(s_len, PERIOD[cfg["p_sel"]], cfg["seed"])
        if cfg["first_after_lock"]:
            self.est_valid = [False, False]
        used = []
        for pol in range(2):
            if self.est_valid[pol]:
                used.append(self.est[pol])
            else:
                used.append(max(8, cfg["noise_default"]))
        scales = [scale(n, cfg["llr_scale"]) for n in used]
        total = s_len * LANES
        llr = np.zeros((2, total, 6), dtype=int)
        stats = np.zeros((s_len, 2, 4), dtype=np.int64)
        energy = [0, 0]
        count = [0, 0]
        for n in range(total):
            b = n // LANES
            for pol in range(2):
                zi, zq = int(z[pol, 0, n]), int(z[pol, 1, n])
                if flag[n]:
                    if erase[pol, n]:
                        continue
                    known = [int(pbits[pol, 0, n]), int(pbits[pol, 1, n])]
                    wrong = int((zi >= 0) != known[0]) + int((zq >= 0) != known[1])
                    stats[b, pol, 2] += wrong
                    # a pilot decided in another quadrant stays out of the estimate
                    if b < s_len // 2 and wrong == 0:
                        ei = zi - (2 * known[0] - 1) * (o << g)
                        eq = zq - (2 * known[1] - 1) * (o << g)
                        energy[pol] += ei * ei + eq * eq
                        count[pol] += 2
                    continue
                if erase[pol, n]:
                    continue
                di, dq = slicer(zi, fmt), slicer(zq, fmt)
                stats[b, pol, 0] += (zi - di) ** 2 + (zq - dq) ** 2
                stats[b, pol, 1] += di * di + dq * dq
                k, sh = scales[pol]
                clipped = False
                for field, d in enumerate(metrics(zi, fmt) + metrics(zq, fmt)):
                    v = rnd(d * k, sh)
                    if v > 31 or v < -31:
                        clipped = True
                    llr[pol, n, field] = max(-31, min(31, v))
                stats[b, pol, 3] += int(clipped)
        for pol in range(2):
            if count[pol] > 0:
                self.est[pol] = min(65535, max(8, (16 * energy[pol]) // count[pol]))
                self.est_valid[pol] = True
        return llr, flag, stats, used


def hexw(v, w):
    return format(v & ((1 << w) - 1), "0%dx" % ((w + 3) // 4))


def build(outdir, name, rng, plan):
    model = DemapModel()
    files = {key: [] for key in ("ctl", "data", "hdr", "llr", "user", "stat", "noise")}
    clips = 0
    reset_beat, reset_sf = 0, 0
    for cfg in plan:
        if cfg.get("reset_before"):
            # the reset lands in the middle of the previous superframe, which is cut short
            keep = len(files["ctl"]) - 100
            for key in ("ctl", "data", "llr", "user", "stat"):
                del files[key][keep:]
            reset_beat, reset_sf = keep, len(files["hdr"])
            model = DemapModel()
        fmt = cfg["fmt"]
        s_len = S_MAX // 2 if cfg["s_half"] else S_MAX
        total = s_len * LANES
        g, m = GRID[fmt], BITS[fmt]
        flag, pbits = pilots(s_len, PERIOD[cfg["p_sel"]], cfg["seed"])
        lv = 2 * rng.integers(0, 1 << m, size=(2, 2, total)) - (1 << m) + 1
        o = OUTER[fmt]
        lv = np.where(flag[None, None, :] == 1, (2 * pbits - 1) * o, lv)
        z = lv * (1 << g) + rng.normal(0, cfg["noise"] * (1 << g), size=lv.shape)
        if cfg.get("wild"):
            wild = rng.random(lv.shape) < cfg["wild"]
            z = np.where(wild, rng.integers(-2048, 2048, size=lv.shape), z)
        z = np.clip(np.round(z), -2048, 2047).astype(int)
        # pilots of the estimate window turned by a quarter, as after a step inside a head
        if cfg.get("turned"):
            window = np.flatnonzero(flag[:total // 2])
            for n in rng.choice(window, size=cfg["turned"], replace=False):
                pol = int(rng.integers(0, 2))
                z[pol, 0, n], z[pol, 1, n] = -z[pol, 1, n], z[pol, 0, n]
        erase = np.zeros((2, total), dtype=int)
        for _ in range(cfg.get("erase_runs", 0)):
            pol = int(rng.integers(0, 2))
            start = int(rng.integers(0, total))
            erase[pol, start:start + int(rng.integers(1, 200))] = 1
        if cfg.get("erase_window"):
            erase[:, :total // 2] = 1
        llr, flag, stats, used = model.superframe(z, erase, cfg)

        # the first superframe after a lock leaves blanked, after its statistics and its noise estimate
        out_erase = erase
        if cfg["first_after_lock"]:
            out_erase = np.ones_like(erase)
            llr = np.zeros_like(llr)
        files["hdr"].append(hexw(cfg["fmt"] | cfg["s_half"] << 2 | cfg["p_sel"] << 3 | cfg["seed"] << 5
                                 | cfg["llr_scale"] << 20 | cfg["noise_default"] << 28
                                 | cfg["first_after_lock"] << 44, 48))
        files["noise"].append(hexw(used[0] | used[1] << 16, 32))
        for b in range(s_len):
            gap = int(rng.integers(1, 6)) if rng.random() < cfg.get("gaps", 0.0) else 0
            if b == 0 and rng.random() < 0.5:
                gap = int(rng.integers(0, 30))
            if b == 0 and cfg.get("reset_before"):
                gap = 0
            ctl = gap | (b == 0) << 8 | (b == s_len - 1) << 9 | b << 10
            data = user = words = 0
            for i in range(LANES):
                n = b * LANES + i
                ctl |= int(flag[n]) << (20 + i)
                for pol in range(2):
                    f = pol * LANES + i
                    ctl |= int(erase[pol, n]) << (20 + LANES + f)
                    data |= (int(z[pol, 0, n]) & 0xFFF) << (24 * f) | (int(z[pol, 1, n]) & 0xFFF) << (24 * f + 12)
                    user |= int(flag[n]) << (2 * f) | int(out_erase[pol, n]) << (2 * f + 1)
                    for field in range(6):
                        words |= (int(llr[pol, n, field]) & 0x3F) << (36 * f + 6 * field)
            stat = 0
            for pol in range(2):
                for item in range(4):
                    stat |= int(stats[b, pol, item]) << (64 * (4 * pol + item))
            clips += int(stats[b, :, 3].sum())
            files["ctl"].append(hexw(ctl, 20 + 3 * LANES))
            files["data"].append(hexw(data, 48 * LANES))
            files["llr"].append(hexw(words, 72 * LANES))
            files["user"].append(hexw(user, 4 * LANES))
            files["stat"].append(hexw(stat, 512))
    for key, lines in files.items():
        with open(os.path.join(outdir, "%s_%s.hex" % (name, key)), "w") as f:
            f.write("\n".join(lines) + "\n")
    with open(os.path.join(outdir, "%s_count.hex" % name), "w") as f:
        f.write("\n".join(hexw(v, 32) for v in (len(files["ctl"]), len(files["hdr"]), reset_beat, reset_sf))
                + "\n")
    print("%s: beats %d, noise in use %s, clipped slots %d" % (name, len(files["ctl"]), files["noise"], clips))


def cfg(fmt=1, s_half=1, p_sel=0, seed=0x7FFF, llr_scale=64, noise_default=0x400, first_after_lock=0,
        noise=0.15, **extra):
    base = {"fmt": fmt, "s_half": s_half, "p_sel": p_sel, "seed": seed, "llr_scale": llr_scale,
            "noise_default": noise_default, "first_after_lock": first_after_lock, "noise": noise}
    base.update(extra)
    return base


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(1220)
    build(outdir, "qam16", rng, [cfg(first_after_lock=1, gaps=0.2, erase_runs=6),
                                 cfg(seed=0x1234, p_sel=1, gaps=0.1, erase_runs=3),
                                 cfg(llr_scale=100, noise=0.3), cfg(s_half=0, p_sel=2, llr_scale=17)])
    build(outdir, "qpsk", rng, [cfg(fmt=0, noise=0.3, llr_scale=200), cfg(fmt=0, noise=0.3, llr_scale=200, gaps=0.3),
                                cfg(fmt=0, noise=0.5, llr_scale=1, p_sel=2)])
    build(outdir, "qam64", rng, [cfg(fmt=2, noise=0.12, noise_default=3000), cfg(fmt=2, noise=0.12, llr_scale=0),
                                 cfg(fmt=2, noise=0.08, llr_scale=255, erase_runs=10, gaps=0.1)])
    # default before the first estimate, after a lock, with no estimate, clamps and overflow
    build(outdir, "edge", rng, [cfg(fmt=1, noise=0.0, noise_default=0, llr_scale=255),
                                cfg(fmt=1, noise=0.0, wild=0.05),
                                cfg(fmt=0, noise=3.0, first_after_lock=1, noise_default=9, wild=0.1),
                                cfg(fmt=2, noise=0.2, erase_window=1, gaps=0.5),
                                cfg(fmt=2, noise=0.2, wild=0.2, llr_scale=3),
                                cfg(fmt=1, noise=0.2, first_after_lock=1, erase_window=1, noise_default=500),
                                cfg(fmt=1, noise=0.2, noise_default=700)])
    # turned pilots left out of the estimate, which the next superframe shows
    build(outdir, "turned", rng, [cfg(fmt=2, noise=0.1), cfg(fmt=2, noise=0.1, turned=3), cfg(fmt=2, noise=0.1),
                                  cfg(fmt=1, noise=0.15, turned=6), cfg(fmt=1, noise=0.15)])
    # reset in mid-traffic clears the estimate, first beat in the first cycle after reset
    build(outdir, "reset", rng, [cfg(noise=0.2), cfg(noise=0.2, noise_default=50), cfg(noise=0.2, reset_before=True),
                                 cfg(noise=0.2)])


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Stimulus and reference output for the lds_fsync and lds_foe unit testbench."""
import math
import os
import sys

import numpy as np

LANES = 8
S_MAX = 512
IQ_W = 10
FREQ_LIMIT = 40960
CLOSE_BEATS = 48
FIRST_BEAT = 12
CHECK_DELAY = 8
HEAD_FLOOR = 6
HEAD_BALANCE = 10
BAUD = 51.2e9
WORD_PER_HZ = 2**20 / BAUD
ALPHA = [round(2**24 * math.atan(2.0**-i) / (2 * math.pi)) for i in range(24)]
GRID = {0: 6, 1: 5, 2: 4}
OUTER = {0: 1, 1: 3, 2: 7}
BITS = {0: 1, 1: 2, 2: 3}


# configuration and lfsr

def s_len(cfg):
    return S_MAX // 2 if cfg["s_half"] else S_MAX


def p_len(cfg):
    return 32 << cfg["p_sel"]


def lfsr_step(state):
    return ((state << 1) & 0x7FFF) | (((state >> 14) ^ (state >> 13)) & 1)


def lfsr_bits(state, count):
    out = []
    for _ in range(count):
        state = lfsr_step(state)
        out.append(state & 1)
    return out, state


def lfsr_advance(state, steps):
    for _ in range(steps):
        state = lfsr_step(state)
    return state


def sb_steps(cfg):
    return 4 * (3 + s_len(cfg) // p_len(cfg))


def quarter(bit_i, bit_q):
    return {(1, 1): 0, (0, 1): 1, (0, 0): 2, (1, 0): 3}[(bit_i, bit_q)]


def head_quarters(state):
    bits, _ = lfsr_bits(state, 16)
    return [[quarter(bits[4 * n + 2 * pol], bits[4 * n + 2 * pol + 1]) for n in range(4)] for pol in range(2)]


def head_strip(state):
    q = head_quarters(state)
    return [[(q[pol][n] - q[pol][n + 1]) % 4 for n in range(3)] for pol in range(2)]


# transmitter and channel

def superframe(cfg, rng):
    s, p, g, o, m = s_len(cfg), p_len(cfg), GRID[cfg["fmt"]], OUTER[cfg["fmt"]], BITS[cfg["fmt"]]
    n_sym = LANES * s
    levels = rng.integers(0, 2**m, size=(2, 2, n_sym)) * 2 - (2**m - 1)
    sym = (levels[:, 0, :] + 1j * levels[:, 1, :]).astype(complex)
    state = cfg["seed"]
    for k in range(LANES):
        for n in range(s):
            if n < 4 or n % p == 0:
                bits, state = lfsr_bits(state, 4)
                for pol in range(2):
                    sym[pol, k * s + n] = (2 * bits[2 * pol] - 1) * o + 1j * (2 * bits[2 * pol + 1] - 1) * o
    return sym * 2**g


def data_only(cfg, rng, n_sym):
    g, m = GRID[cfg["fmt"]], BITS[cfg["fmt"]]
    levels = rng.integers(0, 2**m, size=(2, 2, n_sym)) * 2 - (2**m - 1)
    return (levels[:, 0, :] + 1j * levels[:, 1, :]) * 2**g


def channel(sym, rng, freq_hz, esn0_db, fmt, tone_hz=0.0, tone_period=0, phase0=0.3):
    n = np.arange(sym.shape[1])
    freq = freq_hz / BAUD * np.ones(len(n))
    if tone_period:
        freq = freq + tone_hz / BAUD * np.sin(2 * np.pi * n / tone_period)
    phase = 2 * np.pi * (np.cumsum(freq) - freq[0]) + phase0
    out = sym * np.exp(1j * phase)[None, :]
    m = BITS[fmt]
    es = (2 * (4**m - 1) / 3) * 4**GRID[fmt]
    if esn0_db is not None:
        sigma = math.sqrt(es / 10 ** (esn0_db / 10) / 2)
        out = out + sigma * (rng.standard_normal(out.shape) + 1j * rng.standard_normal(out.shape))
    re = np.clip(np.floor(out.real + 0.5), -512, 511).astype(np.int64)
    im = np.clip(np.floor(out.imag + 0.5), -512, 511).astype(np.int64)
    return re + 1j * im


# coarse arithmetic of the correlator

def rnd(x, s):
    return x if s == 0 else (x + (1 << (s - 1))) >> s


def coarse(v):
    return np.clip((v.astype(np.int64) + 8) >> 4, -16, 15)


def coarse_c(z):
    return coarse(np.real(z).astype(np.int64)) + 1j * coarse(np.imag(z).astype(np.int64))


def energy(z):
    return (np.real(z) ** 2 + np.imag(z) ** 2).astype(np.int64)


def mag(z):
    a = np.abs(np.real(z)).astype(np.int64)
    b = np.abs(np.imag(z)).astype(np.int64)
    return np.maximum(a, b) + ((3 * np.minimum(a, b)) >> 3)


def hunt_metric(h, cfg):
    """Pass flag of every candidate m0 of the coarse stream h[pol, m]."""
    s, p = s_len(cfg), p_len(cfg)
    jmax = s // p - 1
    n_sym = h.shape[1]
    count = n_sym - 3 * s - 4
    if count <= 0:
        return np.zeros(0, dtype=bool)
    e = energy(h[0]) + energy(h[1])
    lag1 = h[:, 1:] * np.conj(h[:, :-1])
    g = e[1:] + e[:-1]
    zh = np.zeros(count, dtype=complex)
    eh = np.zeros(count, dtype=np.int64)
    low = np.zeros(count, dtype=bool)
    heads = []
    for k in range(4):
        strip = head_strip(lfsr_advance(cfg["seed"], k * sb_steps(cfg)))
        head = np.zeros(count, dtype=np.int64)
        for n in range(3):
            idx = np.arange(count) + k * s + n
            for pol in range(2):
                zh += lag1[pol, idx] * (1j ** strip[pol][n])
            head += g[idx]
        eh += head
        low |= head < HEAD_FLOOR
        heads.append(head)
    if HEAD_BALANCE:
        low |= HEAD_BALANCE * np.min(heads, axis=0) < eh
    stream, _ = lfsr_bits(cfg["seed"], 4 * (4 + jmax))
    quarters = [[quarter(stream[4 * t + 2 * pol], stream[4 * t + 2 * pol + 1]) for pol in range(2)]
                for t in range(4 + jmax)]
    w = np.zeros(count, dtype=complex)
    ew = np.zeros(count, dtype=np.int64)
    for j in range(1, jmax + 1):
        earlier = 0 if j == 1 else 2 + j
        later = 3 + j
        idx = np.arange(count) + j * p
        for pol in range(2):
            lagp = h[pol, idx] * np.conj(h[pol, idx - p])
            w += lagp * (1j ** ((quarters[earlier][pol] - quarters[later][pol]) % 4))
        ew += e[idx] + e[idx - p]
    zh = np.round(zh.real) + 1j * np.round(zh.imag)
    w = np.round(w.real) + 1j * np.round(w.imag)
    total = mag(zh) + mag(w)
    return (256 * total > cfg["hunt_thr"] * (eh + ew)) & ~low


def head_check(head, state, thr):
    """head[pol][n] complex raw samples, n = 0..3."""
    strip = head_strip(state)
    zc = 0j
    ec = 0
    for n in range(3):
        for pol in range(2):
            later = coarse_c(np.array([head[pol][n + 1]]))[0]
            earlier = coarse_c(np.array([head[pol][n]]))[0]
            zc += later * np.conj(earlier) * (1j ** strip[pol][n])
            ec += int(energy(np.array([later]))[0] + energy(np.array([earlier]))[0])
    zc = complex(round(zc.real), round(zc.imag))
    return 256 * int(mag(np.array([zc]))[0]) > thr * ec


# frequency estimate and de-rotation

def cordic(x, y, iterations=20):
    x, y = 4 * x, 4 * y
    if x >= 0:
        a = 8
    elif y >= 0:
        x, y, a = y, -x, 2**22 + 8
    else:
        x, y, a = -y, x, 3 * 2**22 + 8
    for i in range(iterations):
        if y >= 0:
            x, y, a = x + (y >> i), y - (x >> i), a + ALPHA[i]
        else:
            x, y, a = x - (y >> i), y + (x >> i), a - ALPHA[i]
    return ((a % 2**24) >> 4) % 2**20


def signed(v, w):
    v %= 2**w
    return v - 2**w if v >= 2 ** (w - 1) else v


def clamp(v):
    if v > FREQ_LIMIT:
        return FREQ_LIMIT, True
    if v < -FREQ_LIMIT:
        return -FREQ_LIMIT, True
    return v, False


def trig_table():
    a = np.arange(1024)
    c = np.minimum(2047, np.floor(2048 * np.cos(2 * np.pi * a / 1024) + 0.5)).astype(np.int64)
    s = np.minimum(2047, np.floor(2048 * np.sin(2 * np.pi * a / 1024) + 0.5)).astype(np.int64)
    return c, s


COS_T, SIN_T = trig_table()


def derotate(data, phase, word):
    """data[pol][lane] complex ints."""
    lanes = np.arange(LANES)
    phi = (phase + lanes * word) % 2**20
    a = ((phi + 512) >> 10) % 1024
    c, s = COS_T[a], SIN_T[a]
    out = []
    for pol in range(2):
        x = np.real(data[pol]).astype(np.int64)
        y = np.imag(data[pol]).astype(np.int64)
        i = np.clip((x * c + y * s + 1024) >> 11, -512, 511)
        q = np.clip((y * c - x * s + 1024) >> 11, -512, 511)
        out.append(i + 1j * q)
    return out


ACQUIRE_GATE = {0: 80, 1: 640, 2: 640}
TRACK_GATE = 1024
KEEP_BOUND = 3 * 2**13
STEP_BOUND = 2**15


def pilot_quarters(state):
    """Quarters [pol][n] of head pilots 0 to 3 and of the far pilot (n = 4)."""
    bits, _ = lfsr_bits(state, 20)
    return [[quarter(bits[4 * n + 2 * pol], bits[4 * n + 2 * pol + 1]) for n in range(5)] for pol in range(2)]


def refine(reference, far_angle, p):
    shift = p.bit_length() - 1
    return reference + rnd(signed(far_angle - (reference << shift), 20), shift)


def checked_word(mixed, coarse_angle, word, word_refined, far_angle, p):
    mixed_word = refine(mixed, far_angle, p)
    coarse_word = refine(coarse_angle, far_angle, p)
    current = refine(word, far_angle, p) if word_refined else None
    quarter = -2**18 <= signed(far_angle - mixed * p, 20) < 2**18
    if quarter or mixed_word == coarse_word or mixed_word == current:
        return mixed_word
    if coarse_word == current:
        return coarse_word
    return None


def relock_word(mixed, tracked, far_angle, p):
    # the old tracked word votes for m alone, and only from the inner half of its own interval
    quarter = -2**18 <= signed(far_angle - tracked * p, 20) < 2**18
    return refine(mixed, far_angle, p) if quarter and refine(tracked, far_angle, p) == refine(mixed, far_angle, p) \
        else None


class Foe:
    def __init__(self):
        self.word = 0
        self.coarse = 0
        self.ready_flag = False
        self.age = 0
        self.phase = 0
        self.oor = False
        self.pending = False
        self.tracked = False
        self.track = 0
        self.shift = 0
        self.frame_cfg = None
        self.far_enabled = False
        self.held = None
        self.ready = None
        self.ready_far = False
        self.updates = 0
        self.failures = 0
        self.word_refined = False
        self.confirm = 0
        self.tracked_seed = None
        self.relock = None
        self.retry = False
        self.missed = False
        self.kept = 0
        self.far_refined = []
        self.relock_hits = 0
        self.dropped = 0
        self.far_step = False
        self.correction = 0
        self.clear()

    def clear(self):
        self.sums = {name: [0j, 0j] for name in ("eq", "a", "b")}
        self.counts = {name: [0, 0] for name in ("a", "b")}
        self.spans = {name: [0j, 0j] for name in ("eq", "a", "b")}
        self.span_counts = {name: [0, 0] for name in ("a", "b")}
        self.heads = 0
        self.far_sum = 0j
        self.far = 0

    def add_head(self, beat):
        """Adds a head and returns its pilot quarters, or None for a head with a step inside it, which is left out."""
        q = pilot_quarters(beat["sb_lfsr"])
        apart = np.zeros((2, 3), dtype=bool)
        for pol in range(2):
            for n in range(3):
                u = beat["data"][pol][n + 1] * np.conj(beat["data"][pol][n]) * (1j ** ((q[pol][n] - q[pol][n + 1]) % 4))
                apart[pol, n] = abs(round(u.imag)) > 2 * round(u.real)
        if apart.sum() == 2 and apart.all(axis=0).any():
            return None
        for pol in range(2):
            for n in range(3):
                r1, r0 = beat["data"][pol][n + 1], beat["data"][pol][n]
                u = r1 * np.conj(r0) * (1j ** ((q[pol][n] - q[pol][n + 1]) % 4))
                u = complex(round(u.real), round(u.imag))
                odd, odd_next = q[pol][n] % 2, q[pol][n + 1] % 2
                name = "eq" if odd == odd_next else ("a" if odd_next else "b")
                self.sums[name][pol] += u
                if name != "eq":
                    self.counts[name][pol] += 1
            # span product of pilots 0 and 3, classed by their parity
            r3, r0 = beat["data"][pol][3], beat["data"][pol][0]
            v = r3 * np.conj(r0) * (1j ** ((q[pol][0] - q[pol][3]) % 4))
            v = complex(round(v.real), round(v.imag))
            odd, odd_last = q[pol][0] % 2, q[pol][3] % 2
            name = "eq" if odd == odd_last else ("a" if odd_last else "b")
            self.spans[name][pol] += v
            if name != "eq":
                self.span_counts[name][pol] += 1
        self.heads += 1
        return q

    def add_far(self, first, far, q):
        for pol in range(2):
            u = far[pol] * np.conj(first[pol]) * (1j ** ((q[pol][0] - q[pol][4]) % 4))
            self.far_sum += complex(round(u.real), round(u.imag))
        self.far += 1

    def result(self):
        zc = 0j
        for pol in range(2):
            na, nb = self.counts["a"][pol], self.counts["b"][pol]
            zc += (na + nb + 1) * self.sums["eq"][pol] + 2 * nb * self.sums["a"][pol] + 2 * na * self.sums["b"][pol]
        zs = 0j
        for pol in range(2):
            ma, mb = self.span_counts["a"][pol], self.span_counts["b"][pol]
            zs += (ma + mb + 1) * self.spans["eq"][pol] + 2 * mb * self.spans["a"][pol] + 2 * ma * self.spans["b"][pol]
        coarse_angle = signed(cordic(int(zc.real), int(zc.imag)), 20)
        far_angle = signed(cordic(int(self.far_sum.real), int(self.far_sum.imag)), 20)
        span_angle = signed(cordic(int(zs.real), int(zs.imag)), 20)
        mixed = rnd(coarse_angle + span_angle, 2) if self.far else coarse_angle
        p = p_len(self.frame_cfg) if self.far else 0
        short = self.heads < 2 * LANES
        if self.pending:
            ready = self.far > 0 and self.heads * ACQUIRE_GATE[self.frame_cfg["fmt"]] >= p * p
            chosen = checked_word(mixed, coarse_angle, self.confirm, self.word_refined, far_angle, p) if ready else None
            if ready and chosen is None and not self.word_refined and self.relock is not None and \
                    self.relock[1] == self.frame_cfg["seed"]:
                chosen = relock_word(mixed, self.relock[0], far_angle, p)
            if ready and chosen is None and self.retry:
                chosen = refine(mixed, far_angle, p)
            # a QPSK acquisition without refinement keeps the tracked word of the same seed near its m
            kept = self.far > 0 and not ready and self.frame_cfg["fmt"] == 0 and \
                self.tracked_seed == self.frame_cfg["seed"] and abs(mixed - self.word) < KEEP_BOUND
            if kept:
                mixed = self.word
            word, oor = clamp(chosen if chosen is not None else mixed)
            second = clamp(refine(mixed, far_angle, p))[0] if ready else 0
            return True, word, oor, mixed, ready, 0, ready and chosen is None, chosen is not None, second, short, kept
        # a tracking window far from c is dropped
        self.far_step = bool(self.tracked and self.track) and abs(signed(coarse_angle - self.coarse, 21)) >= STEP_BOUND
        if self.tracked and self.track and not self.far_step:
            gain = ACQUIRE_GATE[self.frame_cfg["fmt"]]
            p = p_len(self.frame_cfg)
            coarse = self.coarse + rnd(signed(coarse_angle - self.coarse, 21), self.shift)
            age = min(self.age + 1, 1 << 16)
            steady = ((1 << (self.shift + 1)) - 1) * self.heads * gain >= p * p
            ready = steady and (self.ready_flag or age >= 1 << (self.shift + 1))
            refined = ready and self.far > 0 and self.heads * TRACK_GATE >= p * p
            chosen = refine(coarse, far_angle, p)
            if refined and self.shift == 0:
                chosen = checked_word(mixed, coarse_angle, self.confirm, self.word_refined, far_angle, p)
            if refined and chosen is None and self.retry:
                chosen = refine(mixed, far_angle, p)
            failed = refined and chosen is None
            target = chosen if refined and not failed else mixed
            word, oor = clamp(self.word + rnd(signed(target - self.word, 21), self.shift))
            second = clamp(refine(mixed, far_angle, p))[0] if failed else 0
            return False, word, oor, coarse, ready, age, failed, refined and not failed, second, short, False
        return None

    def step(self, beat, idle=0):
        boundary = beat["beat"] == 0
        word = self.word
        delta = 0
        # a gap of S_MAX cycles or more ends the tracked word
        if idle >= S_MAX:
            self.tracked_seed = None

        # a hit takes the tracked word of the old lock as it was before this beat
        if beat["hit"]:
            relock = (self.word, self.tracked_seed) if self.tracked_seed is not None and self.word_refined else None
            self.relock_hits += relock is not None

        # correction for the lanes: the change that the next boundary makes with the result at hand
        if beat["eof"]:
            applies = self.ready is not None and (self.ready[0] or self.tracked)
            self.correction = self.ready[1] - self.word if applies else 0
        failed = False
        short = False
        if boundary and self.ready is not None and (self.ready[0] or self.tracked):
            acquired, new, oor, self.coarse, self.ready_flag, self.age, failed, refined, second, short, kept = \
                self.ready
            if not acquired and not failed and self.shift > 0:
                # a tracked superframe with a missed head leaves K as it was
                if not self.missed:
                    self.tracked_seed = self.frame_cfg["seed"]
            elif not kept:
                self.tracked_seed = None
            self.kept += kept
            if acquired and self.ready_far:
                self.far_refined.append(refined)
            # a failed check leaves its own refined m as the second word of the next check
            self.word_refined = refined or failed
            self.confirm = second if failed else new
            self.retry = failed
            if self.ready_far:
                self.relock = None
            delta = new - self.word
            word = new
            self.oor = oor
            self.updates += 1
        elif boundary and self.tracked:
            self.tracked_seed = None
            self.dropped += self.far_step

        # an acquisition keeps its heads until the end of the first tracked superframe
        keep = boundary and self.pending and not self.tracked
        # and a failed check or the last acquisition in QPSK keeps a short window unless S or P changes
        last_acquired = boundary and self.ready is not None and self.ready[0] and self.tracked and \
            self.frame_cfg["fmt"] == 0
        if boundary and (failed or last_acquired) and short and beat["sof"]:
            keep = keep or all(beat["cfg"][key] == self.frame_cfg[key] for key in ("s_half", "p_sel"))
        if boundary and self.tracked:
            self.pending = False

        # a word that fails the agreement check erases its superframe and is acquired again
        if failed:
            self.pending = True
            self.failures += 1
            if beat["sof"]:
                beat["first_after_lock"] = True
        phase = 0 if beat["hit"] else self.phase
        tap = (phase, word)
        out = derotate(beat["data"], phase, word)
        self.phase = (phase + LANES * word) % 2**20
        self.word = word
        if boundary or beat["hit"]:
            self.ready = None
            self.far_step = False
        if beat["hit"]:
            self.relock = relock
            self.retry = False
            self.pending = True
            self.word_refined = False
            self.tracked = False
            self.far_enabled = False
            self.held = None
        if boundary:
            self.missed = False
            self.tracked = beat["sof"]
            self.track = beat["cfg"]["foe_track"] if beat["sof"] else 0
            self.shift = beat["cfg"]["foe_shift"] if beat["sof"] else 0
        if beat["sof"]:
            self.frame_cfg = beat["cfg"]
            self.far_enabled = True

        # window
        if (boundary and not keep) or beat["hit"]:
            self.clear()
        close = beat["beat"] in (S_MAX // 2 - CLOSE_BEATS, S_MAX - CLOSE_BEATS)
        if close and self.heads:
            self.ready = self.result()
            self.ready_far = self.far > 0
        if self.held is not None and beat["beat"] == self.held[0]:
            self.add_far(self.held[1], [beat["data"][0][0], beat["data"][1][0]], self.held[2])
            self.held = None
        if beat["sb_first"]:
            self.missed = self.missed or beat["sb_miss"]
            q = self.add_head(beat)
            self.held = None
            if self.far_enabled and q is not None:
                p = p_len(self.frame_cfg)
                first = [beat["data"][0][0], beat["data"][1][0]]
                if p < LANES:
                    self.add_far(first, [beat["data"][0][p], beat["data"][1][p]], q)
                else:
                    self.held = (beat["beat"] + p // LANES, first, q)
        return out, tap, delta

    def abandon(self):
        self.tracked = False


# frame sync reference

def run_model(raw, cfg0, cfg1=None, commit_after=None):
    """raw: complex [pol, beat, lane] of accepted beats. Returns output records and events."""
    n_beats = raw.shape[1]
    h = coarse_c(raw.reshape(2, -1))
    cache = {}

    def passes(cfg):
        key = (cfg["seed"], cfg["s_half"], cfg["p_sel"], cfg["hunt_thr"])
        if key not in cache:
            cache[key] = hunt_metric(h, cfg)
        return cache[key]

    active = dict(cfg0)
    pending = None
    sof_count = 0
    hunt_start = 0
    state, count, lane, beat_idx, epoch = "hunt", 0, 0, 0, 0
    missed = False
    sf_cfg = dict(active)
    tracker = 0
    first_pending = lock_new = in_progress = False
    results = {}
    formed = []
    events = {"hits": 0, "abandons": 0, "gained": 0, "lost": 0, "switches": 0, "candidates": 0}
    cand = None
    cand_tag = 0
    cand_results = {}
    # the beat formed after the last input beat is complete only when its framing is not shifted
    padded = np.concatenate([raw, np.zeros((2, 1, LANES), dtype=raw.dtype)], axis=1)
    for y in range(n_beats + 1):
        lane_used = lane
        b_act = s_len(active) // LANES
        res = results.pop(y - CHECK_DELAY, None)
        state_before = state
        missed_before = missed
        gained = drop = hit_take = switch = False

        # candidate framing: its own beat, its own head check, acting eight beats later like the framing's
        cand_beat = None
        if cand is not None:
            cand_beat = cand["beat"]
            cand["beat"] = (cand_beat + 1) % s_len(active)
            if cand_beat % b_act == 0:
                state_sb = lfsr_advance(active["seed"], (cand_beat // b_act) * sb_steps(active))
                data = np.concatenate([padded[:, y - 1, :], padded[:, y, :]], axis=1)
                data = data[:, cand["lane"]:cand["lane"] + 4]
                cand_results[y] = (cand_tag, head_check([data[0], data[1]], state_sb, active["check_thr"]))
        cand_res = cand_results.pop(y - CHECK_DELAY, None)
        cand_held = cand is not None

        decided = state in ("verify", "lock") and res is not None and res[0] == epoch
        if decided:
            if state == "verify":
                if res[1]:
                    count += 1
                    if count >= active["k"] + missed:
                        state, count, gained = "lock", 0, True
                elif not missed and active["k"] <= 7:
                    missed, count = True, 0
                else:
                    state, count, drop = "hunt", 0, True
            else:
                if res[1]:
                    count = max(count - 1, 0)
                else:
                    count += 1
                    if count >= active["l"]:
                        state, count, drop = "hunt", 0, True
                        events["lost"] += 1
        if cand_held and cand_res is not None and cand_res[0] == cand_tag:
            if cand_res[1]:
                cand["count"] = min(cand["count"] + 1, active["k"] + 1)
            elif not cand["missed"] and active["k"] <= 7:
                cand["missed"], cand["count"] = True, 0
            else:
                cand = None
        if cand is not None and cand_beat != s_len(active) - 1 and (state == "hunt" or count >= 3):
            ready = cand["count"] >= active["k"] + cand["missed"]
            late = cand["missed"] and cand_beat == s_len(active) - 2
            if ready or late:
                if state_before == "lock":
                    events["lost"] += 1
                if ready:
                    state, count, switch, gained = "lock", 0, True, True
                else:
                    state, count, switch = "verify", cand["count"], True
                    events["verify_switches"] = events.get("verify_switches", 0) + 1
                missed = cand["missed"]
                events["switches"] += 1
                events["switch_at"] = y
                events["switch_locked"] = state_before == "lock"
        t0 = y - 3 * b_act - FIRST_BEAT
        open_verify = state_before == "verify" and missed_before and not decided
        hunt_now = state_before == "lock" or (state_before == "hunt" and state == "hunt") or open_verify
        renewed = False
        if not cand_held and not switch and hunt_now and t0 >= hunt_start:
            ok = passes(active)
            row = ok[t0 * LANES:(t0 + 1) * LANES] if (t0 + 1) * LANES <= len(ok) else []
            if len(row) and row.any():
                hit_lane = int(np.argmax(row))
                first_beat = 3 * b_act + FIRST_BEAT
                names = hit_lane == lane and beat_idx == first_beat - 1 and s_len(sf_cfg) == s_len(active)
                if state_before == "hunt" or (open_verify and not names):
                    renewed = state_before == "verify"
                    state, count, hit_take, missed = "verify", 0, True, False
                elif state_before == "lock" and not names:
                    cand_tag = (cand_tag + 1) % 4
                    cand = {"lane": hit_lane, "beat": first_beat, "count": 0, "missed": False}
                    events["candidates"] += 1
        valid_beat = state_before != "hunt" and state != "hunt" and not switch and not renewed
        starts = state == "lock" or (state == "verify" and missed)
        rec = None
        if switch:
            lane = cand["lane"]
            beat_idx = cand["beat"]
            epoch += 1
            sf_cfg = dict(active)
            k1 = -(-beat_idx // b_act)
            tracker = lfsr_advance(active["seed"], k1 * sb_steps(active))
            first_pending = True
            cand = None
        elif hit_take:
            events["hits"] += 1
            lane = hit_lane
            beat_idx = 3 * b_act + FIRST_BEAT
            epoch += 1
            sf_cfg = dict(active)
            k1 = -(-beat_idx // b_act)
            tracker = lfsr_advance(active["seed"], k1 * sb_steps(active))
            first_pending = True
        elif valid_beat:
            start = beat_idx == 0
            cfg_now = dict(sf_cfg)
            sof = False
            if start:
                cfg_now = dict(pending if (state == "lock" and pending is not None) else active)
                sof = starts
            b_now = s_len(cfg_now) // LANES
            last = (not start) and beat_idx == s_len(sf_cfg) - 1
            sb_first = beat_idx % b_now == 0
            sb_lfsr = cfg_now["seed"] if start else tracker
            data = np.concatenate([padded[:, y - 1, :], padded[:, y, :]], axis=1)[:, lane:lane + LANES]
            rec = {"lane": lane, "beat": beat_idx, "sof": sof, "eof": last and in_progress, "sb_first": sb_first,
                   "sb_lfsr": sb_lfsr, "data": [data[0], data[1]], "hit": first_pending,
                   "cfg": cfg_now, "first_after_lock": lock_new}
            if sb_first:
                match = head_check([data[0][:4], data[1][:4]], sb_lfsr, active["check_thr"])
                results[y] = (epoch, match)
                rec["sb_miss"] = not match
            else:
                rec["sb_miss"] = False
            first_pending = False
            if start:
                sf_cfg = cfg_now
                tracker = lfsr_advance(cfg_now["seed"], sb_steps(cfg_now))
                if sof:
                    sof_count += 1
                    if state == "verify":
                        events["verify_sofs"] = events.get("verify_sofs", 0) + 1
                    if not rec["first_after_lock"] and "first_data_at" not in events:
                        events["first_data_at"] = y - 1
                    if "switch_at" in events and "data_at" not in events and not rec["first_after_lock"]:
                        events["data_at"] = y - 1
                    if pending is not None:
                        if any(pending[key] != active[key] for key in ("seed", "s_half", "p_sel")):
                            hunt_start = y + 2
                            cand = None
                        active = dict(pending)
                        pending = None
                    if commit_after is not None and sof_count == commit_after:
                        pending = dict(cfg1)
            elif sb_first:
                tracker = lfsr_advance(tracker, sb_steps(sf_cfg))
            beat_idx = 0 if last else beat_idx + 1
        if gained:
            events["gained"] += 1
        if rec is not None and rec["sof"]:
            lock_new = False
        if hit_take or switch:
            lock_new = True
        abandon = (drop or switch or renewed) and in_progress
        if rec is not None and rec["sof"]:
            in_progress = True
        elif (rec is not None and rec["eof"]) or drop or switch or renewed:
            in_progress = False
        if abandon:
            events["abandons"] += 1
        formed.append((rec, abandon, y < n_beats or lane_used == 0))
    return formed, events


# file output

def hex_beat(data):
    value = 0
    for pol in range(2):
        for lane in range(LANES):
            z = data[pol][lane]
            i = int(np.real(z)) & 0x3FF
            q = int(np.imag(z)) & 0x3FF
            value |= (i | (q << 10)) << (20 * (pol * LANES + lane))
    return value


def cfg_word(cfg):
    return (cfg["fmt"] | cfg["s_half"] << 2 | cfg["p_sel"] << 3 | cfg["seed"] << 5 | cfg["k"] << 20 |
            cfg["l"] << 24 | cfg["hunt_thr"] << 28 | cfg["check_thr"] << 36 | cfg["foe_track"] << 44 |
            cfg["foe_shift"] << 45)


def idle_cycles(formed, valid):
    """Cycles without a beat at lds_foe before each formed beat. A beat of lane 0 is complete with the input beat
    before the one that forms it and leaves a cycle after that beat."""
    cycles = np.flatnonzero(valid)
    idle = {}
    last = None
    for y, (rec, _, complete) in enumerate(formed):
        if rec is None or not complete:
            continue
        cycle = cycles[y - 1] + 1 if rec["lane"] == 0 else cycles[y]
        idle[y] = 0 if last is None else cycle - last - 1
        last = cycle
    return idle


def write_case(outdir, name, raw, valid, cfg0, cfg1=None, commit_after=None, notes=()):
    path = os.path.join(outdir, name)
    os.makedirs(path, exist_ok=True)
    formed, events = run_model(raw, cfg0, cfg1, commit_after)
    idle = idle_cycles(formed, valid)
    foe = Foe()
    exp_lines, tap_lines, eof_lines = [], [], []
    abandons = 0
    words = []
    leaving = [(y, rec, abandon) for y, (rec, abandon, complete) in enumerate(formed) if complete]
    hits = sum(1 for _, rec, _ in leaving if rec is not None and rec["hit"])
    for y, rec, abandon in leaving:
        if abandon:
            foe.abandon()
            abandons += 1
        if rec is None:
            continue
        out, tap, delta = foe.step(rec, idle[y])
        flags = (int(rec["sof"]) | int(rec["eof"]) << 1 | int(rec["sb_first"]) << 2 | int(rec["sb_miss"]) << 3 |
                 rec["beat"] << 4 | rec["sb_lfsr"] << 16 | (int(rec["first_after_lock"]) if rec["sof"] else 0) << 31)
        exp_lines.append("%x" % (flags << (40 * LANES) | hex_beat(out)))
        if rec["sb_first"]:
            tap_lines.append("%x" % (tap[0] << 18 | tap[1] % 2**18))
        if rec["eof"]:
            eof_lines.append("%x" % (foe.correction % 2**18))
        if rec["sof"]:
            words.append("%x" % (rec["cfg"]["seed"] << 36 | (tap[1] % 2**18) << 18 | delta % 2**18))
    beats = len(valid)
    accepted = raw.shape[1]
    stream = raw.reshape(2, accepted, LANES)
    with open(os.path.join(path, "in.hex"), "w") as f:
        u = 0
        for v in valid:
            if v:
                f.write("%x\n" % (1 << (40 * LANES) | hex_beat([stream[0, u], stream[1, u]])))
                u += 1
            else:
                f.write("0\n")
    with open(os.path.join(path, "exp.hex"), "w") as f:
        f.write("\n".join(exp_lines) + "\n")
    with open(os.path.join(path, "tap.hex"), "w") as f:
        f.write("\n".join(tap_lines) + "\n")
    with open(os.path.join(path, "eof.hex"), "w") as f:
        f.write("\n".join(eof_lines + ["0"]) + "\n")
    with open(os.path.join(path, "sof.txt"), "w") as f:
        f.write("\n".join(words) + "\n")
    with open(os.path.join(path, "cfg.hex"), "w") as f:
        f.write("%x\n%x\n" % (cfg_word(cfg0), cfg_word(cfg1 or cfg0)))
    with open(os.path.join(path, "summary.txt"), "w") as f:
        f.write("%d %d %d %d %d %d %d %d %d\n" % (beats, len(exp_lines), len(tap_lines), len(words), hits, abandons,
                                               events["gained"], events["lost"], commit_after or 0))
        f.write("%d %d\n" % (foe.word % 2**18, int(foe.oor)))
        for note in notes:
            f.write(note + "\n")
    return events, foe


def kept_words(raw, valid, cfg):
    formed, _ = run_model(raw, cfg)
    idle = idle_cycles(formed, valid)
    foe = Foe()
    for y, (rec, abandon, complete) in enumerate(formed):
        if not complete:
            continue
        if abandon:
            foe.abandon()
        if rec is not None:
            foe.step(rec, idle[y])
    return foe.kept


def sof_words(raw, cfg0, cfg1, commit_after):
    formed, _ = run_model(raw, cfg0, cfg1, commit_after)
    foe = Foe()
    words = []
    for rec, abandon, complete in formed:
        if not complete:
            continue
        if abandon:
            foe.abandon()
        if rec is None:
            continue
        _, tap, _ = foe.step(rec)
        if rec["sof"]:
            words.append(tap[1])
    return words, foe.word


def gaps(rng, n_beats, rate, max_len=6):
    valid = []
    for _ in range(n_beats):
        while rng.random() < rate:
            valid.extend([0] * int(rng.integers(1, max_len + 1)))
        valid.append(1)
    return valid


def build_stream(rng, cfg, n_sf, lead, freq_hz, esn0_db, tone_hz=0.0, tone_period=0, tx_cfgs=None):
    parts = [data_only(cfg, rng, lead)]
    for index in range(n_sf):
        tx = tx_cfgs[index] if tx_cfgs else cfg
        parts.append(superframe(tx, rng))
    sym = np.concatenate(parts, axis=1)
    sym = channel(sym, rng, freq_hz, esn0_db, cfg["fmt"], tone_hz, tone_period)
    n_beats = sym.shape[1] // LANES
    return sym[:, :n_beats * LANES].reshape(2, n_beats, LANES)


def base_cfg(**kw):
    cfg = {"fmt": 1, "s_half": 0, "p_sel": 1, "seed": 0x7FFF, "k": 4, "l": 8, "hunt_thr": 104, "check_thr": 96,
           "foe_track": 1, "foe_shift": 4}
    cfg.update(kw)
    return cfg


ESN0_BER3 = {0: 9.8, 1: 16.5, 2: 22.5}
ESN0_ACCEPT_QPSK = 10.43

# the specification's true-head miss probability at CHECK_THR 96 in QPSK at its acceptance SNR, and its hunt
# pass probability at HUNT_THR 104 on random data
HEAD_MISS_SPEC = 1.23e-3
HUNT_PASS_SPEC = 1.09e-6
EDGE_TOLERANCE = 1500
# the word after a switch at LANES = 8 must lie within the pull-in range of the QPSK lanes
SWITCH_TOLERANCE = 8000


def false_hit_rate(rng):
    """Hunt passes per candidate on random QPSK data at the QPSK BER 1e-3 SNR."""
    cfg = base_cfg(fmt=0, s_half=1, p_sel=2, seed=0x1234)
    total = 0
    hits = 0
    for _ in range(10):
        sym = channel(data_only(cfg, rng, 250000), rng, 0.7e9, ESN0_BER3[0], 0)
        ok = hunt_metric(coarse_c(sym), cfg)
        total += len(ok)
        hits += int(ok.sum())
    return hits, total


def head_miss_rate(rng, fmt, esn0_db, count):
    """Misses of the head check at the reset CHECK_THR on true heads with 1 GHz of offset."""
    misses = 0
    o = OUTER[fmt] * 2**GRID[fmt]
    for _ in range(count):
        state = int(rng.integers(1, 2**15))
        q = head_quarters(state)
        head = np.array([[o * (1 + 1j) * 1j ** q[pol][n] for n in range(4)] for pol in range(2)])
        sym = channel(head, rng, 1.0e9, esn0_db, fmt, phase0=rng.random() * 2 * np.pi)
        misses += not head_check([sym[0], sym[1]], state, base_cfg()["check_thr"])
    return misses


def head_false_match_rate(rng, thr, count=4000):
    """Matches of the head check on random QPSK data at the QPSK BER 1e-3 SNR."""
    matches = 0
    for _ in range(count):
        state = int(rng.integers(1, 2**15))
        sym = channel(data_only(base_cfg(fmt=0), rng, 4), rng, 0.5e9, ESN0_BER3[0], 0)
        matches += head_check([sym[0], sym[1]], state, thr)
    return matches / count


def reacquired_within(events, cfg, change, name, from_lock):
    """The first superframe with data after a switch starts less than 3 S beats after the change."""
    data = events.get("data_at")
    print(name, events, "change at beat", change, "first superframe with data at", data)
    if events["switches"] != 1 or events["lost"] != 1 or events.get("switch_locked") != from_lock:
        print("FAIL %s: the lock was not taken over by one switch" % name)
        sys.exit(1)
    if data is None or data - change >= 3 * s_len(cfg):
        print("FAIL %s: no superframe with data within 3 S of the change" % name)
        sys.exit(1)
    return data - change


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(20261220)

    # hunt, verify and lock in each format with gaps
    for fmt, name, s_half, p_sel, freq, lead in ((0, "hunt_qpsk", 1, 1, 0.3e9, 5 + 8 * 37),
                                                  (1, "hunt_16qam", 0, 0, -1.0e9, 3 + 8 * 100),
                                                  (2, "hunt_64qam", 1, 2, 1.5e9, 7 + 8 * 11)):
        cfg = base_cfg(fmt=fmt, s_half=s_half, p_sel=p_sel, seed=0x2A5F + fmt)
        raw = build_stream(rng, cfg, 6 if s_half else 4, lead, freq, ESN0_BER3[fmt])
        valid = gaps(rng, raw.shape[1], 0.1)
        events, foe = write_case(outdir, name, raw, valid, cfg)
        print(name, events, "word", foe.word, "true", round(freq * WORD_PER_HZ))

    # loss after a burst of garbage and reacquisition
    cfg = base_cfg(fmt=1, s_half=1, p_sel=1, seed=0x0F0F)
    raw = build_stream(rng, cfg, 8, 2 + 8 * 50, 0.5e9, ESN0_BER3[1])
    burst = slice(3 * 256 + 40, 3 * 256 + 40 + 400)
    raw[:, burst, :] = 0
    valid = gaps(rng, raw.shape[1], 0.05)
    events, foe = write_case(outdir, "loss", raw, valid, cfg)
    print("loss", events)
    if events["lost"] != 1 or events["gained"] != 2 or events["abandons"] != 1:
        print("FAIL loss: expected one loss, one abandon and a reacquisition")
        sys.exit(1)

    # long gaps straddling every superframe boundary
    cfg = base_cfg(fmt=1, s_half=1, p_sel=0, seed=0x4321)
    lead = 6 + 8 * 20
    raw = build_stream(rng, cfg, 5, lead, -0.4e9, ESN0_BER3[1])
    valid = []
    for u in range(raw.shape[1]):
        pos = (u * LANES - lead) % (LANES * 256)
        if pos < LANES * 2 or pos > LANES * 254:
            valid.extend([0] * 9)
        valid.append(1)
    events, foe = write_case(outdir, "gaps_boundary", raw, valid, cfg)
    print("gaps_boundary", events)

    # offset at the edge of capture with the tone, scaled to the real steepest slope
    period = 32 * LANES * 256
    tone = 140e6 * period / (BAUD / 35e3)
    for name, freq in (("edge_plus", 2.0e9 - tone), ("edge_minus", -2.0e9 + tone)):
        cfg = base_cfg(fmt=1, s_half=1, p_sel=1, seed=0x5A5A, foe_shift=2)
        raw = build_stream(rng, cfg, 36, (1 if freq > 0 else 0) + 8 * 9, freq, ESN0_BER3[1], tone, period)
        valid = gaps(rng, raw.shape[1], 0.02)
        n_end = raw.shape[1] * LANES - 1 - (1 if freq > 0 else 0) - 8 * 9
        true_word = max(-FREQ_LIMIT, min(FREQ_LIMIT, (freq + tone * math.sin(2 * math.pi * n_end / period)) * WORD_PER_HZ))
        events, foe = write_case(outdir, name, raw, valid, cfg,
                                 notes=("tone period %d symbols, amplitude %.0f Hz" % (period, tone),))
        note = "final word %d, true %.0f, tolerance %d" % (foe.word, true_word, EDGE_TOLERANCE)
        with open(os.path.join(outdir, name, "summary.txt"), "a") as f:
            f.write(note + "\n")
        print(name, events, note)
        if events["lost"] or events["gained"] != 1 or abs(foe.word - true_word) > EDGE_TOLERANCE:
            print("FAIL %s: lock not kept or estimate outside the tolerance" % name)
            sys.exit(1)

    # offset beyond the capture range
    cfg = base_cfg(fmt=0, s_half=1, p_sel=1, seed=0x3C3C)
    raw = build_stream(rng, cfg, 5, 4 + 8 * 30, 2.6e9, ESN0_BER3[0] + 3)
    valid = gaps(rng, raw.shape[1], 0.05)
    events, foe = write_case(outdir, "clamp", raw, valid, cfg)
    print("clamp", events, "word", foe.word, foe.oor)
    if foe.word != FREQ_LIMIT or not foe.oor:
        print("FAIL clamp: word not limited")
        sys.exit(1)

    # seed change at a locked boundary
    cfg0 = base_cfg(fmt=1, s_half=1, p_sel=1, seed=0x1357)
    cfg1 = dict(cfg0, seed=0x7531)
    lead = 5 + 8 * 60
    probe = build_stream(np.random.default_rng(7), cfg0, 8, lead, 0.2e9, ESN0_BER3[1])
    formed, _ = run_model(probe, cfg0)
    first_sof = next(y for y, (rec, _, _) in enumerate(formed) if rec is not None and rec["sof"])
    sf_index = round(((first_sof - 1) * LANES - lead) / (LANES * 256))
    commit_after = 2
    change_at = sf_index + commit_after
    tx = [cfg0 if i < change_at else cfg1 for i in range(8)]
    raw = build_stream(np.random.default_rng(7), cfg0, 8, lead, 0.2e9, ESN0_BER3[1], tx_cfgs=tx)
    valid = gaps(rng, raw.shape[1], 0.05)
    events, foe = write_case(outdir, "seed_change", raw, valid, cfg0, cfg1, commit_after)
    print("seed_change", events)

    # random data only, the hunt must agree with the reference hit for hit
    # The case keeps the old thresholds and K = 3, at which a false hit survives verify often enough to be seen.
    cfg = base_cfg(fmt=0, s_half=1, p_sel=2, seed=0x1234, hunt_thr=64, check_thr=64, k=3)
    sym = channel(data_only(cfg, rng, 8 * 6000), rng, 0.7e9, ESN0_BER3[0], 0)
    raw = sym.reshape(2, -1, LANES)
    hits, total = false_hit_rate(rng)
    rate = hits / total
    note = "false hits %d in %d candidates, rate %.3g, limit %.3g at HUNT_THR %d" % (
        hits, total, rate, HUNT_PASS_SPEC, base_cfg()["hunt_thr"])
    print(note)
    if rate > HUNT_PASS_SPEC:
        print("FAIL false-hit rate above the limit")
        sys.exit(1)

    # The pilots of 16-QAM and 64-QAM sit on the outer ring at their own BER 1e-3 SNR, far above the QPSK
    # acceptance SNR, so the QPSK limit holds for them too. The margin is 3.3 standard deviations of the count.
    for fmt, esn0_db, count in ((0, ESN0_ACCEPT_QPSK, 20000), (1, ESN0_BER3[1], 3000), (2, ESN0_BER3[2], 3000)):
        misses = head_miss_rate(rng, fmt, esn0_db, count)
        limit = count * HEAD_MISS_SPEC + 3.3 * math.sqrt(count * HEAD_MISS_SPEC)
        print("head check misses, format %d at %.2f dB: %d of %d, limit %.1f" % (fmt, esn0_db, misses, count, limit))
        if misses > limit:
            print("FAIL head check misses above the limit")
            sys.exit(1)
    for thr in (64, 96):
        print("head check matches on QPSK data at CHECK_THR %d: %.4f" % (thr, head_false_match_rate(rng, thr)))
    events, foe = write_case(outdir, "false_hit", raw, [1] * raw.shape[1], cfg, notes=(note,))
    print("false_hit", events)

    # the largest K at S = 512: verify crosses two boundaries and the acquisition sums 28 heads
    cfg = base_cfg(fmt=2, s_half=0, p_sel=1, seed=0x6B6B, k=15)
    raw = build_stream(rng, cfg, 6, 5 + 8 * 12, 1.2e9, ESN0_BER3[2] + 6)
    valid = gaps(rng, raw.shape[1], 0.02)
    events, foe = write_case(outdir, "k_max", raw, valid, cfg)
    print("k_max", events, "word", foe.word, "true", round(1.2e9 * WORD_PER_HZ))
    if events["gained"] != 1 or events["lost"]:
        print("FAIL k_max: lock not gained once and kept")
        sys.exit(1)

    # symbols deleted while locked, then a new SEED committed while locked, each with a new framing that starts a few
    # beats after the change, so the candidate is taken while the old lock is still held
    cfg = base_cfg(fmt=0, s_half=1, p_sel=2, seed=0x4C1D)
    sf_symbols = LANES * s_len(cfg)
    lead = 6 + 8 * 45
    rng_jump = np.random.default_rng(13)
    sym = np.concatenate([data_only(cfg, rng_jump, lead)] + [superframe(cfg, rng_jump) for _ in range(7)], axis=1)
    cut = lead + 3 * sf_symbols - 5 * LANES - 3
    sym = np.delete(sym, np.s_[cut:cut + 13], axis=1)
    sym = channel(sym, rng_jump, 0.4e9, ESN0_ACCEPT_QPSK, 0)
    raw = sym[:, :sym.shape[1] // LANES * LANES].reshape(2, -1, LANES)
    valid = gaps(rng_jump, raw.shape[1], 0.05)
    events, foe = write_case(outdir, "jump_locked", raw, valid, cfg)
    reacquired_within(events, cfg, -(-cut // LANES), "jump_locked", True)
    formed, _ = run_model(raw, cfg)
    sofs = [y for y, (rec, _, _) in enumerate(formed) if rec is not None and rec["sof"]]
    words, _ = sof_words(raw, cfg, cfg, None)
    word = words[sofs.index(events["data_at"] + 1)]
    error = word - round(0.4e9 * WORD_PER_HZ)
    print("jump_locked word of the first superframe with data %d, error %d, limit %d, kept words %d"
          % (word, error, SWITCH_TOLERANCE, foe.kept))
    if abs(error) > SWITCH_TOLERANCE:
        print("FAIL jump_locked: word after the switch outside the limit")
        sys.exit(1)
    kept_base = foe.kept

    # jump_locked at SHIFT = 0, where no tracked word is kept, then with the switch one superframe later, where the
    # word is kept, and again with FOE.TRACK cleared for the superframe before the switch, which clears K
    variants = (("jump_shift0", dict(foe_shift=0), 0, None), ("jump_late", {}, 1, None),
                ("jump_track_off", dict(foe_track=0), 1, 2))
    kept = {"jump_locked": kept_base}
    for name, change, later, commit in variants:
        rng_jump = np.random.default_rng(13)
        sym = np.concatenate([data_only(cfg, rng_jump, lead)] + [superframe(cfg, rng_jump) for _ in range(8)], axis=1)
        moved = cut + later * sf_symbols
        sym = np.delete(sym, np.s_[moved:moved + 13], axis=1)
        sym = channel(sym, rng_jump, 0.4e9, ESN0_ACCEPT_QPSK, 0)
        raw = sym[:, :sym.shape[1] // LANES * LANES].reshape(2, -1, LANES)
        valid = gaps(rng_jump, raw.shape[1], 0.05)
        changed = dict(cfg, **change)
        if commit is None:
            events, foe = write_case(outdir, name, raw, valid, changed)
        else:
            events, foe = write_case(outdir, name, raw, valid, cfg, changed, commit)
        kept[name] = foe.kept
        print(name, events, "kept words %d" % foe.kept)
        if events["switches"] != 1:
            print("FAIL %s: no switch after the lock" % name)
            sys.exit(1)
    if not kept["jump_locked"] or not kept["jump_late"]:
        print("FAIL jump_late: the switch keeps no word, so jump_shift0 and jump_track_off cannot fail")
        sys.exit(1)
    if kept["jump_shift0"] or kept["jump_track_off"]:
        print("FAIL jump_shift0, jump_track_off: a tracked word was kept", kept)
        sys.exit(1)

    # jump_late in 64-QAM, whose seven-head acquisition after the switch is not refined at P = 128 and takes m
    unrefined_cfg = dict(cfg, fmt=2)
    rng_jump = np.random.default_rng(13)
    sym = np.concatenate([data_only(unrefined_cfg, rng_jump, lead)] +
                         [superframe(unrefined_cfg, rng_jump) for _ in range(8)], axis=1)
    moved = cut + sf_symbols
    sym = np.delete(sym, np.s_[moved:moved + 13], axis=1)
    sym = channel(sym, rng_jump, 0.4e9, ESN0_BER3[2] + 3, 2)
    raw = sym[:, :sym.shape[1] // LANES * LANES].reshape(2, -1, LANES)
    valid = gaps(rng_jump, raw.shape[1], 0.05)
    events, foe = write_case(outdir, "jump_unrefined", raw, valid, unrefined_cfg)
    print("jump_unrefined", events, "refined acquisitions with far products %s, word %d, true %d"
          % (foe.far_refined, foe.word, round(0.4e9 * WORD_PER_HZ)))
    if events["switches"] != 1 or len(foe.far_refined) < 2 or foe.far_refined[-1]:
        print("FAIL jump_unrefined: expected one switch and an unrefined acquisition with far products after it")
        sys.exit(1)

    # jump_late with a gap of S_MAX cycles after the last tracked update, which clears K, and with the gap moved into
    # the superframe of that update, which also has a missed head, so that the update leaves K clear
    for name in ("jump_gap", "jump_miss"):
        rng_jump = np.random.default_rng(13)
        sym = np.concatenate([data_only(cfg, rng_jump, lead)] + [superframe(cfg, rng_jump) for _ in range(8)], axis=1)
        moved = cut + sf_symbols
        sym = np.delete(sym, np.s_[moved:moved + 13], axis=1)
        sym = channel(sym, rng_jump, 0.4e9, ESN0_ACCEPT_QPSK, 0)
        clean = sym[:, :sym.shape[1] // LANES * LANES].reshape(2, -1, LANES).copy()
        if name == "jump_miss":
            head = moved - 3 * s_len(cfg) - (moved - lead) % s_len(cfg)
            sym[:, head:head + 4] = 0
        raw = sym[:, :sym.shape[1] // LANES * LANES].reshape(2, -1, LANES)
        valid = gaps(rng_jump, raw.shape[1], 0.05)
        at = int(np.flatnonzero(valid)[moved // LANES + (10 if name == "jump_gap" else -100)])
        valid = valid[:at] + [0] * S_MAX + valid[at:]
        events, foe = write_case(outdir, name, raw, valid, cfg)
        print(name, events, "kept words %d" % foe.kept)
        if events["switches"] != 1:
            print("FAIL %s: no switch after the lock" % name)
            sys.exit(1)
        if foe.kept:
            print("FAIL %s: a tracked word was kept" % name)
            sys.exit(1)
        if name == "jump_miss" and not kept_words(clean, valid, cfg):
            print("FAIL jump_miss: the stream without the missed head keeps no word, so the case cannot fail")
            sys.exit(1)

    # jump_late in 16-QAM at P = 64, whose tracked words are refined, with a gap of exactly S_MAX idle cycles at
    # lds_foe before the hit, which then finds K clear and holds no relock word, and with one idle cycle less
    gap_cfg = dict(cfg, fmt=1, p_sel=1)
    rng_jump = np.random.default_rng(13)
    sym = np.concatenate([data_only(gap_cfg, rng_jump, lead)] + [superframe(gap_cfg, rng_jump) for _ in range(8)],
                         axis=1)
    moved = cut + sf_symbols
    sym = np.delete(sym, np.s_[moved:moved + 13], axis=1)
    sym = channel(sym, rng_jump, 0.4e9, ESN0_BER3[1] + 3, 1)
    raw = sym[:, :sym.shape[1] // LANES * LANES].reshape(2, -1, LANES)
    valid = gaps(rng_jump, raw.shape[1], 0.05)
    formed, _ = run_model(raw, gap_cfg)
    hits = [y for y, (rec, _, complete) in enumerate(formed) if complete and rec is not None and rec["hit"]]
    relock_hits = {}
    for idle_before in (S_MAX - 1, S_MAX):
        timed = None
        for lead_beat in (hits[-1], hits[-1] - 1):
            at = int(np.flatnonzero(valid)[lead_beat])
            start = idle_cycles(formed, valid)[hits[-1]]
            trial = valid[:at] + [0] * max(idle_before - start, 0) + valid[at:]
            if idle_cycles(formed, trial)[hits[-1]] == idle_before:
                timed = trial
                break
        if timed is None:
            print("FAIL jump_gap_hit: no gap gives %d idle cycles before the hit" % idle_before)
            sys.exit(1)
        name = "jump_gap_hit" if idle_before == S_MAX else "jump_gap_hit_short"
        events, foe = write_case(outdir, name, raw, timed, gap_cfg)
        relock_hits[idle_before] = foe.relock_hits
        print(name, events, "hits with a relock word %d" % foe.relock_hits)
        if events["switches"] != 1:
            print("FAIL %s: no switch after the lock" % name)
            sys.exit(1)
    if relock_hits[S_MAX] or not relock_hits[S_MAX - 1]:
        print("FAIL jump_gap_hit: the hit after S_MAX idle cycles holds a relock word, or the one after S_MAX - 1 "
              "does not, so the case cannot fail", relock_hits)
        sys.exit(1)

    cfg0 = base_cfg(fmt=0, s_half=1, p_sel=2, seed=0x0BAD)
    cfg1 = dict(cfg0, seed=0x5EED)
    rng_seed = np.random.default_rng(17)
    lead = 2 + 8 * 70
    commit_after = 2
    probe = np.concatenate([data_only(cfg0, rng_seed, lead)] + [superframe(cfg0, rng_seed) for _ in range(4)], axis=1)
    probe = channel(probe, rng_seed, -0.6e9, ESN0_ACCEPT_QPSK, 0)
    probe = probe[:, :probe.shape[1] // LANES * LANES].reshape(2, -1, LANES)
    formed, _ = run_model(probe, cfg0)
    first_sof = next(y for y, (rec, _, _) in enumerate(formed) if rec is not None and rec["sof"])
    sf_index = round(((first_sof - 1) * LANES - lead) / sf_symbols)
    boundary = lead + (sf_index + commit_after) * sf_symbols
    parts = [data_only(cfg0, rng_seed, lead)] + [superframe(cfg0, rng_seed) for _ in range(sf_index + commit_after)]
    parts += [superframe(cfg0, rng_seed)[:, :5 * LANES + 3]] + [superframe(cfg1, rng_seed) for _ in range(4)]
    sym = channel(np.concatenate(parts, axis=1), rng_seed, -0.6e9, ESN0_ACCEPT_QPSK, 0)
    raw = sym[:, :sym.shape[1] // LANES * LANES].reshape(2, -1, LANES)
    valid = gaps(rng_seed, raw.shape[1], 0.05)
    events, foe = write_case(outdir, "seed_locked", raw, valid, cfg0, cfg1, commit_after)
    # The heads of the old framing miss from the boundary on, which drops the old lock before the candidate has its
    # fourth match, so this switch comes from HUNT with the candidate that was taken while locked.
    reacquired_within(events, cfg0, boundary // LANES, "seed_locked", False)
    if foe.kept:
        print("FAIL seed_locked: a tracked word of the old SEED was kept")
        sys.exit(1)

    # a foreign seed for one superframe while the framing stays locked, whose tracking window must be dropped
    cfg = base_cfg(fmt=1, s_half=1, p_sel=1, seed=0x2468)
    lead = 5 + 8 * 60
    probe = build_stream(np.random.default_rng(19), cfg, 9, lead, 0.3e9, ESN0_BER3[1])
    formed, _ = run_model(probe, cfg)
    first_sof = next(y for y, (rec, _, _) in enumerate(formed) if rec is not None and rec["sof"])
    foreign_at = round(((first_sof - 1) * LANES - lead) / (LANES * 256)) + 4
    rng_seed = np.random.default_rng(23)
    for _ in range(40):
        foreign = int(rng_seed.integers(1, 0x8000))
        tx = [dict(cfg, seed=foreign) if i == foreign_at else cfg for i in range(9)]
        raw = build_stream(np.random.default_rng(19), cfg, 9, lead, 0.3e9, ESN0_BER3[1], tx_cfgs=tx)
        _, events = run_model(raw, cfg)
        if not events["lost"]:
            break
    valid = gaps(rng_seed, raw.shape[1], 0.05)
    events, foe = write_case(outdir, "foreign_track", raw, valid, cfg)
    error = foe.word - round(0.3e9 * WORD_PER_HZ)
    print("foreign_track", events, "foreign seed %d, dropped windows %d, final word error %d" % (
        foreign, foe.dropped, error))
    if events["lost"] or events["gained"] != 1 or foe.dropped != 1 or abs(error) > 1000:
        print("FAIL foreign_track: the lock must hold, one window must be dropped and the word stay near the offset")
        sys.exit(1)

    # FOE.TRACK cleared after lock
    # A shift of 0 takes every estimate whole, which makes any update that should not happen visible in the word.
    cfg0 = base_cfg(fmt=1, s_half=1, p_sel=1, seed=0x2468, foe_shift=0)
    cfg1 = dict(cfg0, foe_track=0)
    rng_off = np.random.default_rng(11)
    raw = build_stream(rng_off, cfg0, 8, 3 + 8 * 40, 0.8e9, ESN0_BER3[1])
    valid = gaps(rng_off, raw.shape[1], 0.05)
    commit_after = 2
    words_on, _ = sof_words(raw, cfg0, cfg0, None)
    events, foe = write_case(outdir, "track_off", raw, valid, cfg0, cfg1, commit_after)
    words_off, _ = sof_words(raw, cfg0, cfg1, commit_after)
    held = words_off[commit_after:]
    print("track_off", events, "words with tracking", words_on, "without", words_off)
    if events["gained"] != 1 or events["lost"] or len(held) < 3:
        print("FAIL track_off: lock not kept over enough superframes")
        sys.exit(1)
    if any(word != held[0] for word in held + [foe.word]):
        print("FAIL track_off: word changed with FOE.TRACK clear")
        sys.exit(1)
    if len(set(words_on[commit_after:])) < 2:
        print("FAIL track_off: tracking would not move the word, the case cannot fail")
        sys.exit(1)

    # one head of the hunted superframe missed, then a second one in the superframe started in VERIFY
    for name, sub_blocks in (("verify_miss", (5,)), ("verify_abandon", (5, LANES + 1))):
        cfg = base_cfg(fmt=0, s_half=1, p_sel=1, seed=0x3C3C)
        rng_miss = np.random.default_rng(29)
        lead = 4 + 8 * 30
        raw = build_stream(rng_miss, cfg, 5, lead, 0.3e9, ESN0_ACCEPT_QPSK)
        stream = raw.reshape(2, -1)
        for k in sub_blocks:
            stream[:, lead + k * s_len(cfg):lead + k * s_len(cfg) + 4] = 0
        raw = stream.reshape(2, -1, LANES)
        valid = gaps(rng_miss, raw.shape[1], 0.05)
        events, foe = write_case(outdir, name, raw, valid, cfg)
        print(name, events)
        if name == "verify_miss":
            ok = (events.get("verify_sofs") == 1 and events["gained"] == 1 and not events["lost"]
                  and not events["abandons"] and events.get("first_data_at", 3 * s_len(cfg)) < 3 * s_len(cfg))
        else:
            ok = events.get("verify_sofs") == 1 and events["abandons"] == 1 and events["gained"] == 1
        if not ok:
            print("FAIL %s: events differ from the rule with one miss" % name)
            sys.exit(1)

    # jump_locked with a missed head of the new framing, which then switches into VERIFY
    cfg = base_cfg(fmt=0, s_half=1, p_sel=2, seed=0x4C1D)
    sf_symbols = LANES * s_len(cfg)
    lead = 6 + 8 * 45
    rng_jump = np.random.default_rng(13)
    sym = np.concatenate([data_only(cfg, rng_jump, lead)] + [superframe(cfg, rng_jump) for _ in range(7)], axis=1)
    cut = lead + 3 * sf_symbols - 5 * LANES - 3
    sym = np.delete(sym, np.s_[cut:cut + 13], axis=1)
    head = lead + 3 * sf_symbols - 13 + 5 * s_len(cfg)
    sym = channel(sym, rng_jump, 0.4e9, ESN0_ACCEPT_QPSK, 0)
    sym[:, head:head + 4] = 0
    raw = sym[:, :sym.shape[1] // LANES * LANES].reshape(2, -1, LANES)
    valid = gaps(rng_jump, raw.shape[1], 0.05)
    events, foe = write_case(outdir, "jump_locked_miss", raw, valid, cfg)
    # L misses of the old framing drop its lock two beats before candidate beat S - 2, so this switch comes from HUNT
    reacquired_within(events, cfg, -(-cut // LANES), "jump_locked_miss", False)
    print("jump_locked_miss kept words %d" % foe.kept)
    if events.get("verify_switches") != 1 or events.get("verify_sofs") != 1:
        print("FAIL jump_locked_miss: no switch into VERIFY")
        sys.exit(1)

    # a superframe of zeros or of low-level noise, as a loss of signal upstream delivers it, and the return of the
    # signal. The reference without the energy tests that keep such heads out must take a false hit.
    loss_return(outdir, "zero_return", 17, 0)
    loss_return(outdir, "noise_return", 1, 10)


def loss_return(outdir, name, seed, sigma):
    global HEAD_FLOOR, HEAD_BALANCE
    cfg = base_cfg(fmt=0, s_half=1, p_sel=1, seed=0x7FFF)
    sf_symbols = LANES * s_len(cfg)
    lead = 3 + 8 * 30
    rng_loss = np.random.default_rng(seed)
    sym = np.concatenate([data_only(cfg, rng_loss, lead)] + [superframe(cfg, rng_loss) for _ in range(6)], axis=1)
    sym = channel(sym, rng_loss, 0.3e9, ESN0_ACCEPT_QPSK, 0)
    cut = np.s_[:, lead + 2 * sf_symbols:lead + 3 * sf_symbols]
    if sigma:
        sym[cut] = np.floor(sigma * rng_loss.standard_normal(sym[cut].shape) + 0.5) \
            + 1j * np.floor(sigma * rng_loss.standard_normal(sym[cut].shape) + 0.5)
    else:
        sym[cut] = 0
    raw = sym[:, :sym.shape[1] // LANES * LANES].reshape(2, -1, LANES)
    valid = gaps(rng_loss, raw.shape[1], 0.05)
    floor, balance = HEAD_FLOOR, HEAD_BALANCE
    HEAD_BALANCE = 0
    if not sigma:
        HEAD_FLOOR = 0
    _, without = run_model(raw, cfg)
    HEAD_FLOOR, HEAD_BALANCE = floor, balance
    events, _ = write_case(outdir, name, raw, valid, cfg)
    print(name, events, "hits without the energy tests", without["hits"])
    if events["lost"] != 1 or events["gained"] != 2 or events["hits"] != 2 or without["hits"] <= 2:
        print("FAIL %s: expected one loss and one relock without a false hit, and a false hit without the energy "
              "tests" % name)
        sys.exit(1)

if __name__ == "__main__":
    main()

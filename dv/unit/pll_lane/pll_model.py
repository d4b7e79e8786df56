"""Bit-accurate model of lds_pll and lds_iqest, written from their unit chapters."""

import math

import numpy as np

PHASE_MOD = 1 << 20
INTEG_W = 26
ERR_W = 18
BLOCK = 16
SEED_LEAD = 16
SF_NUMBERS = 256
SLOPE_LANES = 64
GRID_SHIFT = {0: 6, 1: 5, 2: 4}
BITS_PER_DIM = {0: 1, 1: 2, 2: 3}
IDENTITY = (0x4000, 0, 0, 0x4000)
LOCK_BOUND = {0: 81920, 1: 32768, 2: 32768}
LOCK_LIMIT = {0: {32: 9, 64: 14, 128: 24}, 1: {128: 48}, 2: None}
# a flagged QPSK lane stays flagged until two segments in a row count at most this
LOCK_CLEAR = {32: 3, 64: 8, 128: 16}
DRIFT_GROUP = 16
DRIFT_BOUND = {0: None, 1: 196608, 2: 196608}
DRIFT_ERASE = 393216
DRIFT_RESTART = 131072
DRIFT_KI_MIN = 10


def rnd(x, s):
    if s == 0:
        return x
    return (x + (1 << (s - 1))) >> s


def sat(x, w):
    return np.clip(x, -(1 << (w - 1)), (1 << (w - 1)) - 1)


def sat_scalar(x, w):
    return max(-(1 << (w - 1)), min((1 << (w - 1)) - 1, x))


def trig_table():
    a = np.arange(1024)
    cos_t = np.minimum(2047, np.floor(2048 * np.cos(2 * np.pi * a / 1024) + 0.5)).astype(np.int64)
    sin_t = np.minimum(2047, np.floor(2048 * np.sin(2 * np.pi * a / 1024) + 0.5)).astype(np.int64)
    return cos_t, sin_t


COS_T, SIN_T = trig_table()


def gain_table():
    table = np.zeros((16, 16), dtype=np.int64)
    for a in range(-7, 8, 2):
        for b in range(-7, 8, 2):
            table[a + 8, b + 8] = math.floor(4096 * a / (2 * math.pi * (a * a + b * b)) + 0.5)
    return table


GAIN = gain_table()


def slice_level(z, fmt):
    g = GRID_SHIFT[fmt]
    limit = (1 << BITS_PER_DIM[fmt]) - 1
    return np.clip(2 * (z >> (g + 1)) + 1, -limit, limit)


def phase_error(z_i, z_q, fmt):
    a = slice_level(z_i, fmt)
    b = slice_level(z_q, fmt)
    u = GAIN[a + 8, b + 8]
    v = GAIN[b + 8, a + 8]
    return sat((z_q * u - z_i * v) << (8 - GRID_SHIFT[fmt]), ERR_W)


ALPHA = [math.floor(2 ** 24 * math.atan(2.0 ** -i) / (2 * math.pi) + 0.5) for i in range(24)]


def cordic(x, y, iterations=12):
    x = 4 * x
    y = 4 * y
    if x >= 0:
        a = 8
    elif y >= 0:
        x, y, a = y, -x, (1 << 22) + 8
    else:
        x, y, a = -y, x, 3 * (1 << 22) + 8
    for i in range(iterations):
        if y >= 0:
            x, y, a = x + (y >> i), y - (x >> i), a + ALPHA[i]
        else:
            x, y, a = x - (y >> i), y + (x >> i), a - ALPHA[i]
    return (a % (1 << 24)) >> 4


def lfsr_bits(state, count):
    bits = []
    for _ in range(count):
        state = ((state << 1) & 0x7FFF) | (((state >> 14) ^ (state >> 13)) & 1)
        bits.append(state & 1)
    return bits


def head_phase(head, phase, freq, lfsr):
    """head[pol][i] = (I, Q) raw pilots; returns the phase of each polarization."""
    bits = lfsr_bits(lfsr, 16)
    result = []
    for pol in range(2):
        stripped = []
        for i in range(4):
            s_i = 1 if bits[4 * i + 2 * pol] else -1
            s_q = 1 if bits[4 * i + 2 * pol + 1] else -1
            x, y = head[pol][i]
            stripped.append(complex(s_i * x + s_q * y, s_i * y - s_q * x))
        # the sum starts at the last pilot whose phase lies atan(4) or more from the pilot before it, once the
        # advance of freq per symbol is turned out of the pair to first order
        first = 0
        for i in range(1, 4):
            turn = stripped[i] * stripped[i - 1].conjugate()
            re, im = int(turn.real), int(turn.imag)
            back_re = (1304 * re + (freq >> 7) * im) >> 10
            back_im = (1304 * im - (freq >> 7) * re) >> 10
            if not (back_re > 0 and abs(back_im) < 4 * back_re):
                first = i
        sum_x = int(sum(value.real for value in stripped[first:]))
        sum_y = int(sum(value.imag for value in stripped[first:]))
        angle = cordic(sum_x, sum_y)
        result.append((angle - phase - (((first + 3) * freq + 1) >> 1)) % PHASE_MOD)
    return result


def end_phase(phase):
    """ph(x): the phase in units of 1/512 turn, the top 9 bits of the lane phase register."""
    return ((phase + 512) % PHASE_MOD) >> 11


class Estimator:
    """lds_iqest state: C per polarization and the two step registers."""

    def __init__(self):
        self.c = [list(IDENTITY), list(IDENTITY)]
        self.step = [[None, None], [None, None]]
        self.acc = [[0, 0, 0, 0], [0, 0, 0, 0]]
        self.widest = 0

    def block_start(self, j, cfg):
        flags = []
        slot = (j >> 4) & 1
        for pol in range(2):
            step = self.step[pol][slot]
            self.step[pol][slot] = None
            update = False
            clipped = False
            held = False
            if cfg["load"] and j == 0:
                self.c[pol] = list(cfg["iq_c"][pol])
            elif cfg["load"] and j == BLOCK:
                pass
            elif cfg["freeze"][pol]:
                pass
            elif step is not None:
                update = True
                values = [self.c[pol][n] + step[n] for n in range(4)]
                self.widest = max(self.widest, *(abs(value) for value in values))
                clipped = any(value != sat_scalar(value, 16) for value in values)
                diagonal_clipped = values[0] != sat_scalar(values[0], 16) or values[3] != sat_scalar(values[3], 16)
                held = diagonal_clipped and step[1] != 0
                for n in range(4):
                    if n in (1, 2) and diagonal_clipped:
                        continue
                    self.c[pol][n] = sat_scalar(values[n], 16)
            flags.append((update, clipped, held))
        return flags

    def sample(self, pol, j, z, cfg):
        fmt = cfg["fmt"]
        g = GRID_SHIFT[fmt]
        a = int(slice_level(np.int64(z[0]), fmt))
        b = int(slice_level(np.int64(z[1]), fmt))
        e_i = (a << g) - z[0]
        e_q = (b << g) - z[1]
        y_i = a << (g + 5)
        y_q = b << (g + 5)
        grad = (e_i * y_i, e_i * y_q, e_q * y_i, e_q * y_q)
        if j % BLOCK == 0:
            self.acc[pol] = list(grad)
        else:
            self.acc[pol] = [a + b for a, b in zip(self.acc[pol], grad)]
        if j % BLOCK == BLOCK - 1:
            slot = (j >> 4) & 1
            if cfg["freeze"][pol]:
                self.step[pol][slot] = None
            else:
                mu = cfg["mu"] + 4
                acc = self.acc[pol]
                off = rnd(acc[1] + acc[2], mu + 1)
                self.step[pol][slot] = (rnd(acc[0], mu), off, off, rnd(acc[3], mu))


class Pll:
    """lds_pll: lanes, head phases, seed and the estimator."""

    def __init__(self, lanes):
        self.lanes = lanes
        self.sample = np.zeros((2, lanes), dtype=np.int64)
        self.mean = np.zeros(2, dtype=np.int64)
        self.trend = np.zeros(2, dtype=np.int64)
        self.number = 0
        self.s_half = 0
        self.after_lock = False
        self.unseeded = False
        self.correction = 0
        self.lost = np.zeros((2, lanes), dtype=bool)
        self.suspect = np.zeros((2, lanes), dtype=bool)
        self.quiet = np.zeros((2, lanes), dtype=bool)
        self.departed = np.zeros((2, lanes), dtype=bool)
        self.moved = np.zeros((2, lanes), dtype=bool)
        self.scattered = np.zeros((2, lanes), dtype=bool)
        self.group_centre = np.zeros((2, lanes), dtype=np.int64)
        self.unsettled = np.zeros((2, lanes), dtype=bool)
        self.far = np.zeros((2, lanes), dtype=bool)
        self.repeated = np.zeros((2, lanes), dtype=bool)
        self.est = Estimator()

    def superframe(self, cfg, hdr, heads, data, number, trace=None):
        """Run one superframe.

        heads[k] = (head[pol][i], phase, freq, lfsr); data[pol, k, j, 2] lane inputs.
        Returns out[pol, k, j, 4] = (p'_I, p'_Q, q'_I, q'_Q), the C and flags seen
        at every block start, and the statistics.
        """
        lanes = self.lanes
        size = data.shape[2]
        fmt = cfg["fmt"]
        kp = cfg["kp"]
        ki = cfg["ki"]
        joint = cfg["joint"]

        theta = np.zeros((2, lanes), dtype=np.int64)
        for k in range(lanes):
            phases = head_phase(*heads[k])
            theta[0, k] = phases[0]
            theta[1, k] = phases[1]
        # a new trend needs two means one period apart
        continues = number == (self.number + 1) % SF_NUMBERS and cfg["s_half"] == self.s_half
        resized = cfg["s_half"] - self.s_half
        self.number = number
        self.s_half = cfg["s_half"]

        # first superframe after a lock from its word correction, and a second that does not continue it also takes
        # out that correction
        unseeded = bool(hdr["first_after_lock"])
        follows_unseeded = self.unseeded
        missed = self.correction if self.after_lock and not continues else 0
        self.after_lock = bool(hdr["first_after_lock"])
        self.unseeded = unseeded
        self.correction = hdr["correction"] if unseeded else 0
        windowed = np.zeros(2, dtype=bool)
        if unseeded:
            integ = np.full((2, lanes), sat(256 * hdr["correction"], INTEG_W), dtype=np.int64)
        else:
            integ = sat(self.sample + self.trend[:, None] - 256 * (hdr["foe_delta"] + missed), INTEG_W)
            # a lane flagged in every segment but the last starts from the target of the FOE update
            # a lane far from the median of its group starts from that median, or from the target of the FOE update
            # when half its group or more is that far
            moved = self.moved & ~self.lost
            regrouped = sat(self.group_centre + self.trend[:, None] - 256 * (hdr["foe_delta"] + missed), INTEG_W)
            integ = np.where(moved, regrouped, integ)
            retargeted = self.lost | (moved & self.scattered)
            integ = np.where(retargeted, sat(256 * hdr.get("window", 0), INTEG_W), integ)
            windowed = retargeted.any(axis=1)
        self.restarted = 0 if unseeded else int(self.lost.sum())
        self.regrouped = 0 if unseeded else int((moved & ~self.scattered).sum())
        self.retargeted = 0 if unseeded else int((moved & self.scattered).sum())
        self.start = integ.copy()

        out = np.zeros((2, lanes, size, 4), dtype=np.int64)
        errors = np.zeros((size, 2, lanes), dtype=np.int64)
        blocks = []
        err_sq = [0, 0]

        for j in range(size):
            if j % BLOCK == 0:
                flags = self.est.block_start(j, cfg)
                blocks.append(([tuple(c) for c in self.est.c], flags))
            if trace is not None:
                trace.append(theta.copy())

            c = np.array(self.est.c, dtype=np.int64)[:, :, None]
            r_i = data[:, :, j, 0]
            r_q = data[:, :, j, 1]
            p_i = sat(rnd(c[:, 0] * r_i + c[:, 1] * r_q, 14), 12)
            p_q = sat(rnd(c[:, 2] * r_i + c[:, 3] * r_q, 14), 12)
            q_i = sat(rnd(c[:, 1] * r_i - c[:, 0] * r_q, 14), 12)
            q_q = sat(rnd(c[:, 3] * r_i - c[:, 2] * r_q, 14), 12)

            index = ((theta + 512) >> 10) & 1023
            cos_v = COS_T[index]
            sin_v = SIN_T[index]
            z_i = sat(rnd(cos_v * p_i - sin_v * q_i, 11), 12)
            z_q = sat(rnd(cos_v * p_q - sin_v * q_q, 11), 12)
            w_i = sat(rnd(cos_v * q_i + sin_v * p_i, 11), 12)
            w_q = sat(rnd(cos_v * q_q + sin_v * p_q, 11), 12)
            out[:, :, j, 0] = z_i
            out[:, :, j, 1] = z_q
            out[:, :, j, 2] = w_i
            out[:, :, j, 3] = w_q

            e = phase_error(z_i, z_q, fmt)
            errors[j] = e

            k = j % lanes
            for pol in range(2):
                err_sq[pol] += int(e[pol, k]) ** 2
                self.est.sample(pol, j, (int(z_i[pol, k]), int(z_q[pol, k])), cfg)

            if j == size - SEED_LEAD:
                sample = integ.copy()
            # end phase difference: the next lane's head phase, none for the last lane, less the own last phase
            if j == size - 1:
                following = np.zeros((2, lanes), dtype=np.int64)
                for k in range(lanes - 1):
                    following[:, k] = [end_phase(value) for value in head_phase(*heads[k + 1])]
                self.end = (following - end_phase(theta)) % 512

            if j >= 4:
                old = errors[j - 4]
                if joint:
                    filt = np.repeat((old[0] + old[1])[None, :], 2, axis=0)
                else:
                    filt = 2 * old
            else:
                filt = np.zeros((2, lanes), dtype=np.int64)
            prop = filt >> (kp + 1)
            if ki > 7:
                step = filt >> (ki - 7)
            else:
                step = filt << (7 - ki)
            theta = (theta + (integ >> 8) + prop) % PHASE_MOD
            integ = sat(integ + step, INTEG_W)

        # seed samples, mean and trend for the next superframe
        levels = int(math.log2(lanes))
        half = lanes // 2
        mean = sample.sum(axis=1) >> levels
        held = self.trend.copy()
        if (unseeded or follows_unseeded) and lanes >= SLOPE_LANES:
            self.trend = sat((sample[:, half:].sum(axis=1) - sample[:, :half].sum(axis=1)) >> (levels - 2), INTEG_W)
        elif unseeded or follows_unseeded:
            self.trend = np.zeros(2, dtype=np.int64)
        elif continues:
            self.trend = sat(mean - self.mean + 256 * hdr["foe_delta"], INTEG_W)
        elif resized > 0:
            self.trend = self.trend >> 1
        elif resized < 0:
            self.trend = sat(self.trend << 1, INTEG_W)
        # no trend from a superframe whose lanes restarted from the window target
        self.trend = np.where(windowed, held, self.trend)
        self.sample = sample
        self.mean = mean

        # lock flags per segment, from the count of errors beyond the bound of the format
        p_len = cfg.get("p", 64)
        beyond = np.abs(errors) > LOCK_BOUND[fmt]
        count = beyond.reshape(size // p_len, p_len, 2, lanes).sum(axis=1)
        limit = (LOCK_LIMIT[fmt] or {}).get(p_len)
        count = np.minimum(count, 63)
        hit = count >= limit if limit is not None else np.zeros(count.shape, bool)
        self.lost = hit[:-1].all(axis=0)

        # held flags of QPSK: a lane is suspect from the start of a superframe after a lock and from every flag of
        # its count, flags every segment it starts suspect, and settles on quiet segments
        held = fmt == 0
        if hdr["first_after_lock"]:
            self.suspect = np.full((2, lanes), held)
            self.quiet = np.zeros((2, lanes), dtype=bool)
        self.lock = hit.copy()
        for segment in range(count.shape[0]):
            for pol in range(2):
                for k in range(lanes):
                    quiet = bool(count[segment, pol, k] <= LOCK_CLEAR[p_len])
                    settled = quiet and self.quiet[pol, k]
                    # the second quiet segment in a row is not flagged, since the lane was quiet from the first on
                    if held and self.suspect[pol, k] and not settled:
                        self.lock[segment, pol, k] = True
                    self.suspect[pol, k] = held and (hit[segment, pol, k] or (self.suspect[pol, k] and not settled))
                    self.quiet[pol, k] = quiet
        # at P = 32 the flag of a segment is still open to its successor's count when lds_slip reads it
        self.lock_early = self.lock.copy()
        if p_len == 32:
            self.lock[:-1] |= hit[1:]
        self.held = int((self.lock_early & ~hit).sum())
        self.back = int((self.lock & ~self.lock_early).sum())

        # departure of each sample from the median of its group, and the flag of the last segment of a lane that
        # departs twice in a row or far, and of every lane of a group in which half the lanes or more departed
        prior = self.departed
        group = min(lanes, DRIFT_GROUP)
        ordered = np.sort(sample.reshape(2, lanes // group, group), axis=2)
        middle = (ordered[..., group // 2 - 1] + ordered[..., group // 2]) >> 1
        self.group_centre = np.repeat(middle, group, axis=1)
        offset = sample - self.group_centre
        bound = DRIFT_BOUND[fmt] if ki >= DRIFT_KI_MIN else None
        if bound is None:
            self.departed = np.zeros((2, lanes), dtype=bool)
        else:
            self.departed = (offset > bound) | (offset < -bound)
        self.far = self.departed & ((offset > DRIFT_ERASE) | (offset < -DRIFT_ERASE))
        if bound is None:
            self.moved = np.zeros((2, lanes), dtype=bool)
        else:
            self.moved = (offset > DRIFT_RESTART) | (offset < -DRIFT_RESTART)
        moves = self.moved.reshape(2, lanes // group, group).sum(axis=2)
        self.scattered = np.repeat(moves >= group // 2, group, axis=1)
        count = self.departed.reshape(2, lanes // group, group).sum(axis=2)
        self.unsettled = np.repeat(count >= group // 2, group, axis=1)
        self.repeated = self.departed & prior
        self.lock[-1] |= self.repeated | self.far | self.unsettled
        self.lock_early[-1] |= self.repeated | self.far | self.unsettled

        stats = (err_sq, size)
        return out, blocks, stats

import numpy as np

from .cordic import angle
from .fixed import (C_W, HEAD_PAIR_SHIFT, HEAD_TURN_GAIN, HEAD_TURN_SHIFT, PHASE_MOD, PQ_W, lfsr_step, rnd,
                    round_half_up, sat, sincos)

F_W = 26
E_W = 18
BLOCK = 16
SF_NUMBERS = 256

# below this the lane slope is mostly noise, so the trend after a lock stays 0
SLOPE_LANES = 64

# lock detector per format: bound on |e| and, per P, the count of symbols above it that erases a segment, none in
# 64-QAM and in 16-QAM below P = 128, where a lane that turns keeps its errors nearly as small as a lane in lock
LOCK_BOUND = (81920, 32768, 32768)
LOCK_LIMIT = ({32: 9, 64: 14, 128: 24}, {128: 48}, None)
# a QPSK lane once flagged stays flagged until two segments in a row count at most LOCK_CLEAR, because a turning
# segment counts below the limit about one time in five at P = 32; at P = 32 the flag of a segment is still open to
# the count of the next one when lds_slip reads it
LOCK_CLEAR = {32: 3, 64: 8, 128: 16}
LOCK_BACK = 32

# departure of a lane sample from the median of its group of lanes, none in QPSK, and the offset that erases the
# last segment at the first departure
DRIFT_GROUP = 16
DRIFT_BOUND = (None, 196608, 196608)
DRIFT_ERASE = 393216
# a restart costs a lane in lock nothing, so a lane restarts from inside the pull-in
DRIFT_RESTART = 131072
# below this KI the samples of lanes in lock spread beyond the bounds, so the check is off
DRIFT_KI_MIN = 10


def detector_table(a, b):
    """t(a, b) = round(4096 a / (2 pi (a^2 + b^2))), odd in a and even in b."""
    a = np.asarray(a, dtype=np.int64)
    b = np.asarray(b, dtype=np.int64)
    magnitude = round_half_up(4096 * np.abs(a) / (2 * np.pi * (a * a + b * b)))
    return np.sign(a) * magnitude


def end_phase(phase):
    """ph(x): the top 9 bits of the lane phase register, which holds x + 512."""
    return ((np.asarray(phase, dtype=np.int64) + 512) % PHASE_MOD) >> 11


def end_difference(head, theta_last):
    """D per (POLS, LANES): ph of the next lane's head minus ph of the own last phase, and minus ph of the own last
    phase alone for the last lane, modulo 512."""
    start = end_phase(head)
    last = end_phase(theta_last)
    following = np.concatenate([start[:, 1:], np.zeros_like(start[:, :1])], axis=1)
    return (following - last) % 512


def lock_flags(error, fmt, p):
    """Segments (POLS, LANES, S/P) in which at least the limit of the format and P of symbols have |e| above the
    bound of the format."""
    count = lock_counts(error, fmt, p)
    if LOCK_LIMIT[fmt] is None or p not in LOCK_LIMIT[fmt]:
        return np.zeros(count.shape, dtype=bool)
    return count >= LOCK_LIMIT[fmt][p]


def lock_counts(error, fmt, p):
    """Symbols per segment (POLS, LANES, S/P) with |e| above the bound of the format, saturated at 63."""
    over = np.abs(np.asarray(error)) > LOCK_BOUND[fmt]
    return np.minimum(over.reshape(over.shape[:-1] + (-1, p)).sum(axis=-1), 63)


def held_flags(count, hit, fmt, p, suspect, quiet, arm):
    """Flags of the segments of one superframe from their counts and the flags of the count alone, with the held
    state of every lane (suspect, and the last segment quiet) before it; returns the flags and the state after it. In
    QPSK a lane is suspect from the first superframe after a lock and from every flag of its count until two segments
    in a row count at most LOCK_CLEAR, and every segment that starts suspect is flagged except the second of those
    two, in which the lane has been quiet since the start of the first. At P = 32 the flag of the count of segment
    s + 1 also sets the flag of segment s of the same superframe."""
    hold = fmt == 0
    count = np.asarray(count)
    hit = np.asarray(hit, dtype=bool)
    flags = hit.copy()
    if arm:
        suspect = np.full(count.shape[:-1], hold)
        quiet = np.zeros(count.shape[:-1], dtype=bool)
    for segment in range(count.shape[-1]):
        calm = count[..., segment] <= LOCK_CLEAR[p]
        settled = calm & quiet
        flags[..., segment] |= hold & suspect & ~settled
        suspect = hold & (hit[..., segment] | (suspect & ~settled))
        quiet = calm
    if p == LOCK_BACK:
        flags[..., :-1] |= hit[..., 1:]
    return flags, suspect, quiet


def lost_lanes(lock):
    """Lanes (POLS, LANES) whose lock detector flagged every segment before the last one. The flag of the last
    segment comes too late for the next seed."""
    return np.asarray(lock, dtype=bool)[..., :-1].all(axis=-1)


def group_centres(sample):
    """R per lane of (POLS, LANES) samples: the median of its group of up to DRIFT_GROUP lanes, the mean of the two
    middle samples rounded down."""
    sample = np.asarray(sample, dtype=np.int64)
    pols, lanes = sample.shape
    group = min(lanes, DRIFT_GROUP)
    ordered = np.sort(sample.reshape(pols, lanes // group, group), axis=-1)
    middle = (ordered[..., group // 2 - 1] + ordered[..., group // 2]) >> 1
    return np.repeat(middle, group, axis=-1)


def drift_enabled(fmt, ki):
    """The departure check runs in 16-QAM and 64-QAM at KI of DRIFT_KI_MIN or more."""
    return DRIFT_BOUND[fmt] is not None and ki >= DRIFT_KI_MIN


def departed_lanes(sample, centre, fmt):
    """Lanes whose sample lies beyond the bound of the format from their group centre."""
    if DRIFT_BOUND[fmt] is None:
        return np.zeros(np.shape(sample), dtype=bool)
    offset = np.asarray(sample, dtype=np.int64) - centre
    return (offset > DRIFT_BOUND[fmt]) | (offset < -DRIFT_BOUND[fmt])


def restarted_lanes(sample, centre, fmt):
    """Lanes whose sample lies beyond DRIFT_RESTART from their group centre, none in QPSK."""
    if DRIFT_BOUND[fmt] is None:
        return np.zeros(np.shape(sample), dtype=bool)
    offset = np.asarray(sample, dtype=np.int64) - centre
    return (offset > DRIFT_RESTART) | (offset < -DRIFT_RESTART)


def far_lanes(sample, centre):
    """Lanes whose sample lies beyond DRIFT_ERASE from their group centre."""
    offset = np.asarray(sample, dtype=np.int64) - centre
    return (offset > DRIFT_ERASE) | (offset < -DRIFT_ERASE)


def unsettled_lanes(departed):
    """Lanes of the groups in which at least half the lanes departed."""
    departed = np.asarray(departed, dtype=bool)
    pols, lanes = departed.shape
    group = min(lanes, DRIFT_GROUP)
    count = departed.reshape(pols, lanes // group, group).sum(axis=-1)
    return np.repeat(count >= group // 2, group, axis=-1)


def shift(value, amount):
    return value << amount if amount >= 0 else value >> -amount


def head_agrees(x, y, freq):
    """Per pilot pair (i - 1, i), i = 1 to 3: the product t = r_i a_i* (r_(i-1) a_(i-1))*, turned back by the
    frequency word to first order, lies less than atan(4), 76 degrees, from the positive real axis, tested as
    re(t) > 0 and |im(t)| < 4 re(t)."""
    step = int(freq) >> HEAD_TURN_SHIFT
    agree = []
    for i in range(1, len(x)):
        a, b, c, d = int(x[i - 1]), int(y[i - 1]), int(x[i]), int(y[i])
        real = a * c + b * d
        imag = a * d - b * c
        turned_real = (HEAD_TURN_GAIN * real + step * imag) >> HEAD_PAIR_SHIFT
        turned_imag = (HEAD_TURN_GAIN * imag - step * real) >> HEAD_PAIR_SHIFT
        agree.append(turned_real > 0 and abs(turned_imag) < 4 * turned_real)
    return agree


def head_start(x, y, freq):
    """First pilot of the head phase: the last pilot that disagrees with the pilot before it, else pilot 0."""
    agree = head_agrees(x, y, freq)
    return max([i + 1 for i, same in enumerate(agree) if not same], default=0)


def head_phase(head, sb_lfsr, phase, freq):
    """head: (POLS, 4, 2) raw head samples of one sub-block; returns h per polarization."""
    state = int(sb_lfsr)
    bits = []
    for _ in range(16):
        state = lfsr_step(state)
        bits.append(state & 1)
    bits = np.array(bits).reshape(4, 4)
    out = []
    for pol in range(2):
        sign_i = 2 * bits[:, 2 * pol] - 1
        sign_q = 2 * bits[:, 2 * pol + 1] - 1
        x = sign_i * head[pol, :, 0] + sign_q * head[pol, :, 1]
        y = sign_i * head[pol, :, 1] - sign_q * head[pol, :, 0]
        start = head_start(x, y, freq)
        a = int(angle(int(x[start:].sum()), int(y[start:].sum()), 12))
        out.append((a - phase - (((start + 3) * freq + 1) >> 1)) % PHASE_MOD)
    return out


def step_c(c, step):
    """C after one step, c00, c01, c10, c11. c01 and c10 keep their value when c00 or c11 saturates."""
    total = np.asarray(c, dtype=np.int64) + np.asarray(step, dtype=np.int64)
    stepped = sat(total, C_W)
    if stepped[0] != total[0] or stepped[3] != total[3]:
        stepped[1:3] = c[1:3]
    return stepped


class Lanes:
    """The PLL lanes of both polarizations with the integrator seed and the IQ estimator."""

    drift_check = True
    held = True
    trend_hold = True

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
        self.c = np.tile(np.array([0x4000, 0, 0, 0x4000], dtype=np.int64), (2, 1))
        self.steps = [None, None]
        self.block = 0
        self.lost = np.zeros((2, lanes), dtype=bool)
        self.departed = np.zeros((2, lanes), dtype=bool)
        self.restarted = np.zeros((2, lanes), dtype=bool)
        self.scattered = np.zeros((2, lanes), dtype=bool)
        self.group_centre = np.zeros((2, lanes), dtype=np.int64)
        self.flagged = np.zeros((2, lanes), dtype=bool)
        self.suspect = np.zeros((2, lanes), dtype=bool)
        self.quiet = np.zeros((2, lanes), dtype=bool)

    def begin_block(self, index, cfg):
        ready = self.steps[0]
        self.steps = [self.steps[1], None]
        for pol in range(2):
            if cfg.iq_load and index == 0:
                self.c[pol] = np.asarray(cfg.iq_c[pol], dtype=np.int64)
            elif cfg.iq_load and index == 1:
                pass
            elif cfg.iq_freeze[pol]:
                pass
            elif ready is not None and ready[pol] is not None:
                self.c[pol] = step_c(self.c[pol], ready[pol])

    def run(self, r, head, cfg, s, first_after_lock, foe_delta, number=None, correction=0, window=0):
        """r: (POLS, LANES, S, 2) lane inputs; head: (POLS, LANES) head phases; number: sof count since reset, the
        next one when not given; correction: word change that lds_foe prepared by the eof of this superframe;
        window: target of that update less the word of this superframe; returns p', q' (POLS, LANES, S, 2)."""
        g, m = cfg.g, cfg.m
        limit = (1 << m) - 1
        lanes = self.lanes

        # means one period apart only when the superframe follows the previous one with the same S
        following = (self.number + 1) % SF_NUMBERS
        number = following if number is None else number % SF_NUMBERS
        continues = number == following and cfg.s_half == self.s_half
        resized = cfg.s_half - self.s_half
        self.number, self.s_half = number, cfg.s_half

        # the first superframe after a lock starts from its own word correction, and a second that does not continue
        # it also takes out that correction, which its foe_delta lacks
        unseeded = bool(first_after_lock)
        follows_unseeded = self.unseeded
        missed = self.correction if self.after_lock and not continues else 0
        self.after_lock, self.unseeded = bool(first_after_lock), unseeded
        self.correction = correction if first_after_lock else 0
        windowed = self.lost | (self.restarted & self.scattered)
        if first_after_lock:
            f = np.full((2, lanes), sat(256 * correction, F_W), dtype=np.int64)
            windowed = np.zeros((2, lanes), dtype=bool)
        else:
            f = sat(self.sample + self.trend[:, None] - 256 * (foe_delta + missed), F_W)
            # a lane far from its group starts from the group median, and a lane that lost most segments to its lock
            # detector cannot pull itself in, so it restarts from the estimate of the window of its own superframe
            f = np.where(self.restarted,
                         sat(self.group_centre + self.trend[:, None] - 256 * (foe_delta + missed), F_W), f)
            # with half a group off together the median lies between the clusters
            f = np.where(windowed, sat(256 * window, F_W), f)
        self.initial = f.copy()
        theta = np.asarray(head, dtype=np.int64) % PHASE_MOD
        errors = [np.zeros((2, lanes), dtype=np.int64)] * 4
        out_p = np.empty((2, lanes, s, 2), dtype=np.int64)
        out_q = np.empty_like(out_p)
        error = np.empty((2, lanes, s), dtype=np.int64)
        gradient = np.zeros((2, 4), dtype=np.int64)
        sample_lane = None

        for j in range(s):
            if j % BLOCK == 0:
                self.begin_block(j // BLOCK, cfg)
                gradient = np.zeros((2, 4), dtype=np.int64)
            c = self.c
            r_i = r[:, :, j, 0]
            r_q = r[:, :, j, 1]
            c00, c01, c10, c11 = (c[:, index, None] for index in range(4))
            p_i = sat(rnd(c00 * r_i + c01 * r_q, 14), PQ_W)
            p_q = sat(rnd(c10 * r_i + c11 * r_q, 14), PQ_W)
            q_i = sat(rnd(c01 * r_i - c00 * r_q, 14), PQ_W)
            q_q = sat(rnd(c11 * r_i - c10 * r_q, 14), PQ_W)

            cos_t, sin_t = sincos(theta)
            z_i = sat(rnd(cos_t * p_i - sin_t * q_i, 11), PQ_W)
            z_q = sat(rnd(cos_t * p_q - sin_t * q_q, 11), PQ_W)
            w_i = sat(rnd(cos_t * q_i + sin_t * p_i, 11), PQ_W)
            w_q = sat(rnd(cos_t * q_q + sin_t * p_q, 11), PQ_W)
            out_p[:, :, j, 0] = z_i
            out_p[:, :, j, 1] = z_q
            out_q[:, :, j, 0] = w_i
            out_q[:, :, j, 1] = w_q

            a = np.clip(2 * (z_i >> (g + 1)) + 1, -limit, limit)
            b = np.clip(2 * (z_q >> (g + 1)) + 1, -limit, limit)
            u = detector_table(a, b)
            v = detector_table(b, a)
            e = sat((z_q * u - z_i * v) << (8 - g), E_W)
            error[:, :, j] = e

            # decimated sample for the iq estimator
            lane = j % lanes
            e_i = (a[:, lane] << g) - z_i[:, lane]
            e_q = (b[:, lane] << g) - z_q[:, lane]
            y_i = a[:, lane] << (g + 5)
            y_q = b[:, lane] << (g + 5)
            gradient += np.stack([e_i * y_i, e_i * y_q, e_q * y_i, e_q * y_q], axis=-1)
            if j % BLOCK == BLOCK - 1:
                step = []
                for pol in range(2):
                    if cfg.iq_freeze[pol]:
                        step.append(None)
                        continue
                    d00 = int(rnd(gradient[pol, 0], cfg.iq_mu + 4))
                    d11 = int(rnd(gradient[pol, 3], cfg.iq_mu + 4))
                    d01 = int(rnd(gradient[pol, 1] + gradient[pol, 2], cfg.iq_mu + 5))
                    step.append(np.array([d00, d01, d01, d11], dtype=np.int64))
                self.steps[1] = step
                self.block += 1

            if cfg.pll_joint:
                combined = e[0] + e[1]
                errors.append(np.stack([combined, combined]))
            else:
                errors.append(2 * e)
            old = errors.pop(0)
            if j == s - 16:
                sample = f.copy()
            if j == s - 1:
                self.end = end_difference(head, theta)
            theta = (theta + (f >> 8) + (old >> (cfg.pll_kp + 1))) % PHASE_MOD
            f = sat(f + shift(old, 7 - cfg.pll_ki), F_W)

        levels = int(np.log2(lanes))
        half = lanes // 2
        mean = sample.sum(axis=1) >> levels
        held = self.trend.copy()
        if (unseeded or follows_unseeded) and lanes >= SLOPE_LANES:
            self.trend = sat((sample[:, half:].sum(axis=1) - sample[:, :half].sum(axis=1)) >> (levels - 2), F_W)
        elif unseeded or follows_unseeded:
            self.trend = np.zeros(2, dtype=np.int64)
        elif continues:
            self.trend = sat(mean - self.mean + 256 * foe_delta, F_W)
        elif resized > 0:
            self.trend = self.trend >> 1
        elif resized < 0:
            self.trend = sat(self.trend << 1, F_W)
        # a restart from the window moves the mean by its jump, which is no change of the carrier
        if self.trend_hold:
            self.trend = np.where(windowed.any(axis=1), held, self.trend)
        self.sample = sample
        self.mean = mean
        self.error = error
        self.hit = lock_flags(error, cfg.fmt, cfg.p)
        self.lock, self.suspect, self.quiet = held_flags(lock_counts(error, cfg.fmt, cfg.p), self.hit, cfg.fmt,
                                                         cfg.p, self.suspect, self.quiet, first_after_lock)
        if not self.held:
            self.lock = self.hit.copy()
        # a lane restarts only when its own counts flagged it, because a held flag can outlast the turning
        self.lost = lost_lanes(self.hit)
        # a lane in lock departs now and then by itself and is back in the group at its next sample, so only a
        # repeated departure, a far one or a group without a majority inside the bound erases the last segment
        prior = self.departed
        self.group_centre = group_centres(sample)
        checked = self.drift_check and drift_enabled(cfg.fmt, cfg.pll_ki)
        self.departed = departed_lanes(sample, self.group_centre, cfg.fmt) if checked \
            else np.zeros((2, lanes), dtype=bool)
        self.restarted = restarted_lanes(sample, self.group_centre, cfg.fmt) if checked \
            else np.zeros((2, lanes), dtype=bool)
        self.scattered = unsettled_lanes(self.restarted)
        far = self.departed & far_lanes(sample, self.group_centre)
        self.flagged = (self.departed & prior) | far | unsettled_lanes(self.departed)
        self.lock[..., -1] |= self.flagged
        return out_p, out_q

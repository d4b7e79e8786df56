from dataclasses import dataclass, field

import numpy as np

from .cordic import angle
from .fixed import PHASE_MOD, rnd, sat, sincos, wrap
from .fsync import quarters, turn

LIMIT = 40960
POLS = 2
ACQUIRE_GATE = {0: 80, 1: 640, 2: 640}
TRACK_GATE = 1024
AGE_LIMIT = 1 << 16
QUARTER_TURN = 1 << 18
KEEP_BOUND = 3 << 13
# a tracking window whose coarse angle lies this far from c is not applied, so that one window of foreign heads
# cannot move c past the alias limit
STEP_BOUND = 1 << 15
# the short window carried after the last QPSK acquisition, off only for measurements
carry_acquisition = True


def clamp(value):
    return max(-LIMIT, min(LIMIT, value))


def signed_angle(vector):
    a = int(angle(int(vector[0]), int(vector[1]), 20))
    return a - PHASE_MOD if a >= PHASE_MOD // 2 else a


def p_of(cfg):
    return 32 << cfg.p_sel


def stripped(later, earlier, k_earlier, k_later):
    product = np.array([int(later[0]) * int(earlier[0]) + int(later[1]) * int(earlier[1]),
                        int(later[1]) * int(earlier[0]) - int(later[0]) * int(earlier[1])], dtype=np.int64)
    return turn(product, (int(k_earlier) - int(k_later)) % 4)


@dataclass
class Window:
    zeq: np.ndarray = field(default_factory=lambda: np.zeros((POLS, 2), dtype=np.int64))
    za: np.ndarray = field(default_factory=lambda: np.zeros((POLS, 2), dtype=np.int64))
    zb: np.ndarray = field(default_factory=lambda: np.zeros((POLS, 2), dtype=np.int64))
    na: np.ndarray = field(default_factory=lambda: np.zeros(POLS, dtype=np.int64))
    nb: np.ndarray = field(default_factory=lambda: np.zeros(POLS, dtype=np.int64))
    heads: int = 0
    zp: np.ndarray = field(default_factory=lambda: np.zeros(2, dtype=np.int64))
    far: int = 0
    # span products r_3 r_0* by the parity class of pilots 0 and 3: same parity, even to odd, odd to even
    span: np.ndarray = field(default_factory=lambda: np.zeros((POLS, 3, 2), dtype=np.int64))
    span_count: np.ndarray = field(default_factory=lambda: np.zeros((POLS, 3), dtype=np.int64))

    def copy(self):
        return Window(self.zeq.copy(), self.za.copy(), self.zb.copy(), self.na.copy(), self.nb.copy(), self.heads,
                      self.zp.copy(), self.far, self.span.copy(), self.span_count.copy())

    def add_head(self, head, k):
        """head (POLS, 4, 2) raw samples, k (5, POLS) quarter indices of the head and far pilot."""
        for pol in range(POLS):
            for n in range(3):
                u = stripped(head[pol, n + 1], head[pol, n], k[n, pol], k[n + 1, pol])
                odd, odd_next = k[n, pol] & 1, k[n + 1, pol] & 1
                if odd == odd_next:
                    self.zeq[pol] += u
                elif not odd:
                    self.za[pol] += u
                    self.na[pol] += 1
                else:
                    self.zb[pol] += u
                    self.nb[pol] += 1
            odd, odd_last = k[0, pol] & 1, k[3, pol] & 1
            kind = 0 if odd == odd_last else (2 if odd else 1)
            self.span[pol, kind] += stripped(head[pol, 3], head[pol, 0], k[0, pol], k[3, pol])
            self.span_count[pol, kind] += 1
        self.heads += 1

    def add_far(self, first, far, k):
        """first, far (POLS, 2) pilot 0 and far pilot samples."""
        for pol in range(POLS):
            self.zp += stripped(far[pol], first[pol], k[0, pol], k[4, pol])
        self.far += 1

    def coarse_sum(self):
        total = np.zeros(2, dtype=object)
        for pol in range(POLS):
            na, nb = int(self.na[pol]), int(self.nb[pol])
            total += (na + nb + 1) * self.zeq[pol].astype(object) + 2 * nb * self.za[pol].astype(object) \
                + 2 * na * self.zb[pol].astype(object)
        return total

    def span_sum(self):
        total = np.zeros(2, dtype=object)
        for pol in range(POLS):
            ma, mb = int(self.span_count[pol, 1]), int(self.span_count[pol, 2])
            total += (ma + mb + 1) * self.span[pol, 0].astype(object) + 2 * mb * self.span[pol, 1].astype(object) \
                + 2 * ma * self.span[pol, 2].astype(object)
        return total


def stepped(head, k):
    """A quarter or half step inside the head: lag-1 product n lies apart in both polarizations and the other four
    products do not. A stripped product is apart when |im| > 2 re, more than atan(2) from the positive real axis, and a
    zero product is not."""
    apart = [[abs(int(u[1])) > 2 * int(u[0])
              for u in (stripped(head[pol, n + 1], head[pol, n], k[n, pol], k[n + 1, pol]) for n in range(3))]
             for pol in range(POLS)]
    return sum(map(sum, apart)) == 2 and any(apart[0][n] and apart[1][n] for n in range(3))


def mixed_word(coarse_angle, span_angle):
    """A_c turns over one symbol and A_s over three, so their sum weights the two estimates 1/4 and 3/4."""
    return int(rnd(coarse_angle + span_angle, 2))


def refine(reference, far_angle, p):
    shift = p.bit_length() - 1
    return reference + int(rnd(wrap(far_angle - (reference << shift), 20), shift))


def inner(reference, far_angle, p):
    """The phase of the reference over P symbols lies within a quarter turn of the far angle."""
    shift = p.bit_length() - 1
    return -QUARTER_TURN <= int(wrap(far_angle - (reference << shift), 20)) < QUARTER_TURN


def relock_vote(mixed, relock, far_angle, p):
    """Word of m when the tracked word of the old lock confirms it and still lies in the inner half of its interval.
    A carrier that moved by about a whole alias at the relock leaves that word on the wrong alias, so it never
    confirms A_c."""
    mixed_word = refine(mixed, far_angle, p)
    if relock is not None and inner(relock, far_angle, p) and refine(relock, far_angle, p) == mixed_word:
        return mixed_word
    return None


def vote(mixed, coarse_angle, word, word_refined, far_angle, p):
    """Refined word of a checked update, or None when the check fails. The word of m passes when A_c gives the same
    word, when m lies in the inner half of its alias interval, or when the current word, itself refined, gives it.
    Otherwise the word of A_c passes when the current word gives it."""
    mixed_word = refine(mixed, far_angle, p)
    coarse_word = refine(coarse_angle, far_angle, p)
    current = refine(word, far_angle, p) if word_refined else None
    if mixed_word in (coarse_word, current) or inner(mixed, far_angle, p):
        return mixed_word
    if coarse_word == current:
        return coarse_word
    return None


def acquire_gate(window, fmt, p):
    return window.far > 0 and window.heads * ACQUIRE_GATE[fmt] >= p * p


def steady_gate(window, fmt, p, shift):
    return ((1 << (shift + 1)) - 1) * window.heads * ACQUIRE_GATE[fmt] >= p * p


def track_gate(window, p):
    return window.far > 0 and window.heads * TRACK_GATE >= p * p


def derotate(symbols, phase):
    cos_t, sin_t = sincos(phase)
    x = symbols[..., 0]
    y = symbols[..., 1]
    return np.stack([sat(rnd(x * cos_t + y * sin_t, 11), 10), sat(rnd(y * cos_t - x * sin_t, 11), 10)], axis=-1)


def keeps(tracked_word, mixed):
    return abs(mixed - tracked_word) < KEEP_BOUND


def prepare(copy, acquire, tracked, tracked_cfg, coarse, ready, age, word, word_refined, confirm=None, last_track=None,
            relock=None, retry=False):
    """The update that the next boundary applies from the latest copy, or None when no rule applies. confirm is the
    second word of the agreement check, the current word unless a failed check left its own refined m. last_track is
    the SEED copy while K is set and None otherwise, relock is the word and SEED copy held by the last hit while K was
    set, and retry is set when the last applied update failed its check."""
    if copy is None or copy.heads == 0:
        return None
    if confirm is None:
        confirm = word
    coarse_angle = signed_angle(copy.coarse_sum())
    far_angle = signed_angle(copy.zp)
    span_angle = signed_angle(copy.span_sum())
    mixed = mixed_word(coarse_angle, span_angle) if copy.far else coarse_angle
    # a window with far products always belongs to a superframe that started with sof
    p = p_of(tracked_cfg) if copy.far else None
    kept = False
    if acquire:
        rule = "acquire"
        ready = bool(copy.far) and acquire_gate(copy, tracked_cfg.fmt, p)
        # an unrefined QPSK acquisition keeps the tracked word of the same SEED unless m lies far from it
        kept = last_track is not None and bool(copy.far) and not ready and tracked_cfg.fmt == 0 and \
            last_track == tracked_cfg.seed and keeps(word, mixed)
        coarse = word if kept else mixed
        age = 0
        checked = ready
        chosen = vote(mixed, coarse_angle, confirm, word_refined, far_angle, p) if checked else None
        # the tracked word of the old lock votes after a relock with the same SEED, where no other second word exists
        relocked = checked and chosen is None and not word_refined and relock is not None and \
            relock[1] == tracked_cfg.seed
        if relocked:
            chosen = relock_vote(mixed, relock[0], far_angle, p)
        # a check right after a failed one takes the word of m, which is then the m of the carried window
        retried = checked and chosen is None and retry
        if retried:
            chosen = refine(mixed, far_angle, p)
        disagree = checked and refine(mixed, far_angle, p) != refine(coarse_angle, far_angle, p)
        failed = checked and chosen is None
        refined = ready and not failed
        word = clamp(chosen if refined else coarse)
        target = word
    elif tracked and tracked_cfg.foe_track and abs(wrap(coarse_angle - coarse, 21)) < STEP_BOUND:
        rule = "track"
        shift = tracked_cfg.foe_shift
        coarse = coarse + int(rnd(wrap(coarse_angle - coarse, 21), shift))
        age = min(age + 1, AGE_LIMIT)
        ready = steady_gate(copy, tracked_cfg.fmt, p_of(tracked_cfg), shift) and \
            (ready or age >= 1 << (shift + 1))
        refined = ready and bool(copy.far) and track_gate(copy, p)
        # with SHIFT = 0 the reference c is the coarse angle of this window alone
        checked = refined and shift == 0
        chosen = vote(mixed, coarse_angle, confirm, word_refined, far_angle, p) if checked \
            else refine(coarse, far_angle, p)
        relocked = False
        retried = checked and chosen is None and retry
        if retried:
            chosen = refine(mixed, far_angle, p)
        disagree = checked and refine(mixed, far_angle, p) != refine(coarse, far_angle, p)
        failed = checked and chosen is None
        refined = refined and not failed
        target = chosen if refined else mixed
        word = clamp(word + int(rnd(wrap(target - word, 21), shift)))
    else:
        return None
    second = clamp(refine(mixed, far_angle, p)) if failed else None
    return dict(rule=rule, kept=kept, coarse=coarse, word=word, ready=ready, age=age, refined=refined, checked=checked,
                second=second, relocked=relocked and chosen is not None, retried=retried,
                disagree=disagree, failed=failed, coarse_angle=coarse_angle,
                far_angle=far_angle, span_angle=span_angle, mixed=mixed, target=clamp(target))


def run(records, symbols, lanes, s_max):
    """Walks the aligned beats in order and fills phase, word, foe_delta and the de-rotated data of valid beats, and
    sets first_after_lock of the sof beat that follows a failed agreement check. A valid record with a cycle field
    (the cycle in which it reaches the block) clears K after a gap of s_max cycles or more.

    symbols: (POLS, M, 2) raw stream. Returns one entry per boundary at which a rule applied: the record index,
    the rule, the coarse word, the word, the copy and its two angles."""
    coarse = 0
    ready = False
    age = 0
    word = 0
    word_refined = False
    confirm = 0
    last_track = None
    copy_track = None
    missed = False
    last_cycle = None
    relock = None
    retry = False
    base = 0
    previous_word = 0
    window = Window()
    held = None
    far_enabled = False
    copy = None
    acquire = False
    tracked = False
    tracked_cfg = None
    updates = []
    for index, record in enumerate(records):
        if record["abandon"]:
            tracked = False
        if not record["valid"]:
            continue
        cfg = record["cfg"]

        # a long gap of tvalid ends the tracked word
        cycle = record.get("cycle")
        if cycle is not None and last_cycle is not None and cycle - last_cycle - 1 >= s_max:
            last_track = None
        last_cycle = cycle
        if record["hit"]:
            # a refined tracked word of the old lock is held as the second word of the next acquisition
            relock = (word, last_track) if last_track is not None and word_refined else None
            retry = False
            base = 0
            window = Window()
            held = None
            far_enabled = False
            copy = None
            acquire = True
            tracked = False
            word_refined = False
        if record["beat"] == 0:
            prepared = prepare(copy, acquire, tracked, tracked_cfg, coarse, ready, age, word, word_refined, confirm,
                               copy_track, relock, retry)
            failed = False
            if prepared is not None:
                coarse, ready, age, word = (prepared[key] for key in ("coarse", "ready", "age", "word"))
                failed = prepared["failed"]
                # a tracked superframe with a missed head leaves K as it was
                if prepared["rule"] == "track" and not failed and tracked_cfg.foe_shift > 0:
                    if not missed:
                        last_track = tracked_cfg.seed
                elif not prepared["kept"]:
                    last_track = None
                word_refined = prepared["refined"] or failed
                confirm = prepared["second"] if failed else word
                retry = failed
                if copy.far:
                    relock = None
                updates.append(dict(index=index, window=copy, **prepared))
            elif tracked:
                last_track = None

            # a failed check and the last acquisition in QPSK keep a short window for the next update unless S or P
            # changes
            carry = failed or (carry_acquisition and prepared is not None and prepared["rule"] == "acquire" and
                               tracked and tracked_cfg.fmt == 0)
            keep = carry and copy.heads < 2 * lanes and record["sof"] and \
                cfg.s_half == tracked_cfg.s_half and cfg.p_sel == tracked_cfg.p_sel

            # acquisition keeps every head from the hit to the end of the first tracked superframe
            if (tracked or not acquire) and not keep:
                window = Window()
            if tracked:
                acquire = False

            # a failed agreement check erases the superframe that starts here and acquires again at its end
            if failed:
                acquire = True
                if record["sof"]:
                    record["first_after_lock"] = True
            copy = None
            missed = False
            tracked = record["sof"]
            tracked_cfg = cfg
        if record["beat"] in (s_max // 2 - 48, s_max - 48):
            copy = window.copy()
            copy_track = last_track

        # the configuration of the beats before the first sof after a hit is not known to the block
        if record["sof"]:
            far_enabled = True

        raw = symbols[:, record["start"]:record["start"] + lanes]
        if held is not None and record["beat"] == held[0]:
            window.add_far(held[2], raw[:, held[1]], held[3])
            held = None
        if record["sb_first"]:
            missed = missed or bool(record["sb_miss"])
            record["head"] = raw[:, :4].copy()
            k = quarters(record["sb_lfsr"], 5)
            held = None
            # a head with a step inside it is left out whole, far product included
            skip = stepped(raw[:, :4], k)
            if not skip:
                window.add_head(raw[:, :4], k)
            if far_enabled and not skip:
                p = p_of(cfg)
                held = (record["beat"] + p // lanes, p % lanes, raw[:, 0].copy(), k)
                if p < lanes:
                    window.add_far(held[2], raw[:, held[1]], k)
                    held = None
        record["phase"] = base
        record["freq"] = word
        # the update of the coming boundary is ready at the eof beat and corrects the superframe that ends
        if record["eof"]:
            prepared = prepare(copy, acquire, tracked, tracked_cfg, coarse, ready, age, word, word_refined, confirm,
                               copy_track, relock, retry)
            record["foe_correction"] = prepared["word"] - word if prepared is not None else 0
            record["foe_window"] = prepared["target"] - word if prepared is not None else 0
        record["coarse"] = coarse
        if record["sof"]:
            record["foe_delta"] = word - previous_word
        record["data"] = derotate(raw, (base + np.arange(lanes) * word) % PHASE_MOD)
        base = (base + lanes * word) % PHASE_MOD
        previous_word = word
    return updates

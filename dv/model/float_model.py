import argparse
from dataclasses import dataclass, field

import numpy as np
import scipy.linalg

import channel
import tx

SKEW_TAPS = 7
SKEW_CENTER = 3
FOE_CLOSE_BEATS = 48
SLOPE_LANES = 64
FOE_LIMIT = 2 * np.pi * 40960 / 2**20
PASS_MARGIN = (1 / 64, 1.5, 4.0)
PASS_SUM = (0.5, 0.0, 0.0)
GUARD_MARGIN = (0.375, 1.5, 4.0)
LOOSE_BOUND = (None, None, 3.0)
END_BOUND = (np.pi / 4, np.pi / 4, 2 * np.pi * 56 / 512)
C_LOW = -2.0
C_HIGH = 32767 / 16384


@dataclass
class Settings:
    kp_shift: int = 4
    ki_shift: int = 10
    joint: bool = False
    loop_delay: int = 5
    b: int = 32
    narrow: bool = False
    m: int = 48
    iq_mu_shift: int = 8
    iq_period: int = 16
    iq_freeze: bool = False
    c_init: np.ndarray | None = None
    skew_mu_shift: int = 10
    skew_freeze: bool = False
    foe_track: bool = True
    foe_shift: int = 4
    noise_default: float | None = None
    genie: frozenset = field(default_factory=frozenset)


@dataclass
class Result:
    bits: np.ndarray
    llr: np.ndarray
    erased: np.ndarray
    data: np.ndarray
    errors: int
    counted: int
    kept_errors: int
    kept: int
    c_history: np.ndarray
    c_final: np.ndarray
    taps: np.ndarray
    turns: list
    output: np.ndarray
    end_differences: list = field(default_factory=list)

    @property
    def ber(self):
        return self.errors / max(self.counted, 1)

    @property
    def ber_unerased(self):
        return self.kept_errors / max(self.kept, 1)


def slice_grid(z, m):
    limit = 2**m - 1
    in_phase = np.clip(2 * np.floor(z.real / 2) + 1, -limit, limit)
    quadrature = np.clip(2 * np.floor(z.imag / 2) + 1, -limit, limit)
    return in_phase + 1j * quadrature


def apply_c(c, y):
    # c has shape (..., 2, 2) and broadcasts against the complex y
    in_phase = c[..., 0, 0] * y.real + c[..., 0, 1] * y.imag
    quadrature = c[..., 1, 0] * y.real + c[..., 1, 1] * y.imag
    return in_phase + 1j * quadrature


def turn(p, q, k):
    k = np.asarray(k) % 4
    return np.select([k == 0, k == 1, k == 2], [p, q, -p], -q)


def symmetric_target(w0):
    rotation, symmetric = scipy.linalg.polar(np.linalg.inv(w0), side="left")
    return symmetric, np.arctan2(rotation[1, 0], rotation[0, 0])


def effective_matrices(received):
    skews = channel.per_pol(received.case.skew)
    matrices = []
    for pol in range(2):
        taps_i, taps_q = channel.skew_taps(skews[pol])
        matrices.append(received.matrices[pol] @ np.diag([taps_i[channel.SKEW_SPAN], taps_q[channel.SKEW_SPAN]]))
    return np.stack(matrices)


def skew_inverse(tau):
    # least-squares 7-tap inverse of each rail
    taps = channel.skew_taps(tau)
    inverse = []
    for rail in taps:
        length = rail.size + SKEW_TAPS - 1
        matrix = np.zeros((length, SKEW_TAPS))
        for t in range(SKEW_TAPS):
            matrix[t:t + rail.size, t] = rail
        target = np.zeros(length)
        target[channel.SKEW_SPAN + SKEW_CENTER] = 1
        inverse.append(np.linalg.lstsq(matrix, target, rcond=None)[0])
    return np.stack(inverse)


def foe_estimate(heads, pilots):
    """Angle of the lag-1 products of the heads, without every head with a step inside it: the same product lies more
    than atan(2) from the positive real axis in both polarizations, and no other product does."""
    stripped = heads * np.conj(pilots)
    products = stripped[..., 1:] * np.conj(stripped[..., :-1])
    apart = np.abs(products.imag) > 2 * products.real
    stepped = apart.all(axis=0).any(axis=-1) & (apart.sum(axis=(0, -1)) == 2)
    return np.angle(np.sum(products[:, ~stepped]))


def step_c(c, step):
    """C of both polarizations after one step, within the range of the 16-bit elements with 14 fraction bits.
    The off-diagonal elements of a polarization keep their value when one of its diagonal elements saturates."""
    total = c + step
    stepped = np.clip(total, C_LOW, C_HIGH)
    clipped = (stepped[:, 0, 0] != total[:, 0, 0]) | (stepped[:, 1, 1] != total[:, 1, 1])
    stepped[clipped, 0, 1] = c[clipped, 0, 1]
    stepped[clipped, 1, 0] = c[clipped, 1, 0]
    return stepped


def head_products(heads, pilots, frequency=0.0):
    """r a* of every head pilot, with the pilots before the last one that lies atan(4) or more from the pilot before
    it set to zero, so that a step inside the head starts the lane in the new phase, and the mean position of the
    pilots kept. The carrier advance of frequency radians per symbol is taken out of the pairs before the test."""
    products = heads * np.conj(pilots)
    turn = products[..., 1:] * np.conj(products[..., :-1]) * np.exp(-1j * frequency)
    apart = ~((turn.real > 0) & (np.abs(turn.imag) < 4 * turn.real))
    first = np.max(np.where(apart, np.arange(1, products.shape[-1]), 0), axis=-1)
    kept = np.where(np.arange(products.shape[-1]) >= first[..., None], products, 0)
    return kept, (first + products.shape[-1] - 1) / 2


def run_pll(r, head_phase, seed, iq, settings, config, genie_theta=None, end=None):
    pols, lanes, s = r.shape
    m = config.m
    theta = head_phase.copy()
    integrator = seed.copy()
    errors = np.zeros((s, pols, lanes))
    sampled = np.zeros((settings.iq_period, pols, 2, 2))
    y_out = np.empty_like(r)
    c_symbol = np.empty((s, pols, 2, 2))
    adapt = not settings.iq_freeze and "c" not in settings.genie
    step = 2.0 ** (2 * tx.grid_shift(config.fmt) - settings.iq_mu_shift - 13)

    for j in range(s):
        # iq step of the block before last
        if j % settings.iq_period == 0:
            iq["steps"].append(None)
            pending = iq["steps"].pop(0)
            if adapt and pending is not None:
                iq["c"] = step_c(iq["c"], pending)
                iq["history"].append(iq["c"].copy())
        c = iq["c"]
        c_symbol[j] = c

        if genie_theta is not None:
            theta = genie_theta[:, :, j]
        y = r[:, :, j] * np.exp(-1j * theta)
        y_out[:, :, j] = y
        z = apply_c(c[:, None], y)
        d = slice_grid(z, m)

        # phase detector and type-II filter
        errors[j] = (z.imag * d.real - z.real * d.imag) / np.abs(d) ** 2
        if end is not None:
            end.setdefault("errors", np.zeros((s, pols, lanes)))[j] = errors[j]
        if settings.joint:
            errors[j] = errors[j].mean(axis=0)
        if j == s - 16:
            sample = integrator.copy()
        if end is not None and j == s - 1:
            end["theta"] = np.broadcast_to(theta, (pols, lanes)).copy()
        lag = settings.loop_delay - 1
        delayed = errors[j - lag] if j >= lag else 0.0
        theta = theta + integrator + 2.0**-settings.kp_shift * delayed
        integrator = integrator + 2.0**-settings.ki_shift * delayed

        # decimated iq gradient from lane j mod lanes
        lane = j % lanes
        # the decision, not y, is the regressor, so noise does not shrink C
        residual = d[:, lane] - z[:, lane]
        vector = d[:, lane]
        sampled[j % settings.iq_period] = np.stack([
            np.stack([residual.real * vector.real, residual.real * vector.imag], axis=-1),
            np.stack([residual.imag * vector.real, residual.imag * vector.imag], axis=-1)], axis=1)
        if (j + 1) % settings.iq_period == 0:
            total = sampled.sum(axis=0)
            off_diagonal = (total[:, 0, 1] + total[:, 1, 0]) / 2
            total[:, 0, 1] = off_diagonal
            total[:, 1, 0] = off_diagonal
            iq["steps"][-1] = step * total if adapt else None

    return y_out, c_symbol, sample


# lock detector: bound on the phase error in turns and the count per segment that flags it, per format and P
LOCK_BOUND = (0.078125, 0.03125, 0.03125)
LOCK_LIMIT = ({32: 9, 64: 14, 128: 24}, {128: 48}, None)


LOCK_CLEAR = {32: 3, 64: 8, 128: 16}


def lock_counts(errors, config):
    beyond = np.abs(np.moveaxis(errors, 0, -1)) / (2 * np.pi) > LOCK_BOUND[config.fmt]
    return beyond.reshape(beyond.shape[:-1] + (-1, config.p)).sum(axis=-1)


def lock_flags(errors, config):
    """Segments (POLS, LANES, S/P) of lanes that did not track, from the phase errors (S, POLS, LANES) in radians."""
    count = lock_counts(errors, config)
    if LOCK_LIMIT[config.fmt] is None or config.p not in LOCK_LIMIT[config.fmt]:
        return np.zeros(count.shape, dtype=bool)
    return count >= LOCK_LIMIT[config.fmt][config.p]


def held_lock_flags(errors, config, suspect, quiet, arm):
    """QPSK lanes stay flagged from the first superframe after a lock and from every flag of their count until two
    segments in a row count at most LOCK_CLEAR, the second of which is not flagged, and at P = 32 the count of a
    segment also flags the segment before it.
    Returns the flags and the held state after the superframe."""
    count = lock_counts(errors, config)
    hit = lock_flags(errors, config)
    hold = config.fmt == 0
    if arm:
        suspect = np.full(count.shape[:-1], hold)
        quiet = np.zeros(count.shape[:-1], dtype=bool)
    flags = hit.copy()
    for segment in range(count.shape[-1]):
        calm = count[..., segment] <= LOCK_CLEAR[config.p]
        settled = calm & quiet
        flags[..., segment] |= hold & suspect & ~settled
        suspect = hold & (hit[..., segment] | (suspect & ~settled))
        quiet = calm
    if config.p == 32:
        flags[..., :-1] |= hit[..., 1:]
    return flags, suspect, quiet


# departure of a lane sample from the median of its group of lanes, in radians per symbol, per format
DRIFT_GROUP = 16
DRIFT_BOUND = (None, 2 * np.pi * 768 / 2**20, 2 * np.pi * 768 / 2**20)
DRIFT_ERASE = 2 * np.pi * 1536 / 2**20
DRIFT_RESTART = 2 * np.pi * 512 / 2**20
# below this KI the samples of lanes in lock spread beyond the bounds, so the check is off
DRIFT_KI_MIN = 10


def group_medians(sample):
    """Median of the integrator samples (POLS, LANES) over each group of up to DRIFT_GROUP lanes, per lane."""
    pols, lanes = sample.shape
    group = min(lanes, DRIFT_GROUP)
    return np.repeat(np.median(sample.reshape(pols, lanes // group, group), axis=-1), group, axis=-1)


def departed_lanes(sample, config, ki):
    """Lanes whose sample lies beyond the bound of the format from the median of their group."""
    bound = DRIFT_BOUND[config.fmt]
    if bound is None or ki < DRIFT_KI_MIN:
        return np.zeros(sample.shape, dtype=bool)
    return np.abs(sample - group_medians(sample)) > bound


def restarted_lanes(sample, config, ki):
    """Lanes whose sample lies beyond DRIFT_RESTART from the median of their group, none in QPSK."""
    if DRIFT_BOUND[config.fmt] is None or ki < DRIFT_KI_MIN:
        return np.zeros(sample.shape, dtype=bool)
    return np.abs(sample - group_medians(sample)) > DRIFT_RESTART


def far_lanes(sample):
    """Lanes whose sample lies beyond DRIFT_ERASE from the median of their group."""
    return np.abs(sample - group_medians(sample)) > DRIFT_ERASE


def unsettled_lanes(departed):
    """Lanes of the groups in which at least half the lanes departed."""
    pols, lanes = departed.shape
    group = min(lanes, DRIFT_GROUP)
    count = departed.reshape(pols, lanes // group, group).sum(axis=-1)
    return np.repeat(count >= group // 2, group, axis=-1)


def bps_phases(settings):
    half_range = np.pi / 8 if settings.narrow else np.pi / 4
    return (2 * np.arange(settings.b) - settings.b + 1) * half_range / settings.b


def run_bps(y, c_symbol, settings, m, genie_angle=None, end=None):
    p1 = apply_c(c_symbol, y)
    q1 = apply_c(c_symbol, 1j * y)
    pols, lanes, s = y.shape
    if genie_angle is not None:
        angle = genie_angle
        return np.cos(angle) * p1 + np.sin(angle) * q1, -np.sin(angle) * p1 + np.cos(angle) * q1

    phases = bps_phases(settings)
    distance = np.empty((settings.b, pols, lanes, s))
    for index, phase in enumerate(phases):
        z = np.cos(phase) * p1 + np.sin(phase) * q1
        distance[index] = np.abs(z - slice_grid(z, m)) ** 2

    # centered window clipped to the sub-block
    cumulative = np.concatenate([np.zeros(distance.shape[:-1] + (1,)), np.cumsum(distance, axis=-1)], axis=-1)
    j = np.arange(s)
    low = np.maximum(0, j - settings.m // 2)
    high = np.minimum(s - 1, j + settings.m // 2 - 1)
    window = cumulative[..., high + 1] - cumulative[..., low]
    best = np.argmin(window, axis=0)

    quarter = np.zeros_like(best)
    if not settings.narrow:
        delta = np.diff(best, axis=-1)
        step = np.where(delta > settings.b // 2, -1, np.where(delta < -settings.b // 2, 1, 0))
        quarter[..., 1:] = np.cumsum(step, axis=-1)
    angle = phases[best] + quarter * np.pi / 2
    if end is not None:
        end["angle"] = angle[..., -1]
    return np.cos(angle) * p1 + np.sin(angle) * q1, -np.sin(angle) * p1 + np.cos(angle) * q1


def pilot_check(p, q, target, fmt):
    """Turn, pass, strong pass and loose pass of every pilot."""
    code = tx.format_code(fmt)
    candidates = np.stack([turn(p, q, k) for k in range(4)])
    cost = np.abs(candidates.real - target.real) + np.abs(candidates.imag - target.imag)
    best = np.argmin(cost, axis=0)
    chosen = np.take_along_axis(candidates, best[None], axis=0)[0]
    real = chosen.real * np.sign(target.real)
    imag = chosen.imag * np.sign(target.imag)
    side = np.minimum(real, imag)
    passed = (side >= PASS_MARGIN[code]) & (real + imag >= PASS_SUM[code])
    loose = np.zeros_like(passed) if LOOSE_BOUND[code] is None else \
        passed & (np.abs(np.abs(chosen.real) - np.abs(chosen.imag)) >= LOOSE_BOUND[code])
    return best, passed, side >= GUARD_MARGIN[code], loose


def slip_decisions(outcomes, qam):
    """outcomes: (turn, passed) or (turn, passed, strong) of the head and of every in-body pilot of one
    sub-block."""
    count = len(outcomes)
    strong = [item[2] if len(item) > 2 else True for item in outcomes]
    loose = [item[3] if len(item) > 3 else False for item in outcomes]

    def agree(a, b):
        return outcomes[a][1] and outcomes[b][1] and outcomes[a][0] == outcomes[b][0]

    # the segment rule takes a loose pilot as failed
    def agree_tight(a, b):
        return agree(a, b) and not loose[a] and not loose[b]

    turns, erase = [], []
    previous = 0
    for segment in range(count):
        if segment < count - 1:
            clean = agree_tight(segment, segment + 1)
            changed = clean and segment > 0 and outcomes[segment][0] != previous
            previous = outcomes[segment][0] if clean else previous
            erase.append(not clean or (changed and not strong[segment]))
        else:
            turn, passed = outcomes[segment][:2]
            passed = passed and not loose[segment]
            erase.append(not passed or turn != previous)
            previous = turn if passed else previous
        turns.append(previous)

    # first pilot that breaks the sequence, lone pilots excepted in 16-QAM and 64-QAM
    reference = 0
    anomaly = None
    for pilot in range(1, count):
        if agree(pilot, reference):
            reference = pilot
        elif qam and pilot < count - 1 and agree(pilot + 1, reference):
            continue
        else:
            anomaly = pilot
            break
    if anomaly is not None:
        confirmed = anomaly < count - 2 and all(agree(later, anomaly) for later in range(anomaly + 1, count))
        if not confirmed:
            erase[anomaly - 1:] = [True] * (count - anomaly + 1)
    return turns, erase


def run_slip(p2, q2, pilots, config):
    s, period = config.s, config.p
    pols, lanes, _ = p2.shape
    segments = s // period

    def check(position):
        return pilot_check(p2[..., position], q2[..., position], pilots[..., position], config.fmt)

    # head vote, three of four passing pilots must agree
    votes = np.zeros((4, pols, lanes), dtype=np.int64)
    for position in range(tx.HEAD_PILOTS):
        best, passed, _, _ = check(position)
        for k in range(4):
            votes[k] += passed & (best == k)
    head = np.argmax(votes, axis=0)
    checks = [(head, votes.max(axis=0) < 3, np.ones_like(head, dtype=bool), np.zeros_like(head, dtype=bool))]
    for index in range(1, segments):
        best, passed, strong, loose = check(index * period)
        checks.append((best, ~passed, strong, loose))

    # pilots that only a symbol shift puts this far from the head decision
    qam = tx.format_code(config.fmt) != 0
    foreign = votes.max(axis=0) < 3
    for best, failed, strong, _ in checks[1:]:
        same = best == head
        foreign |= (failed | ~same) if qam else (~failed & strong & ~same)

    turns = np.zeros((pols, lanes, segments), dtype=np.int64)
    erase = np.zeros((pols, lanes, segments), dtype=bool)
    for pol in range(pols):
        for lane in range(lanes):
            outcomes = [(int(best[pol, lane]), not bool(failed[pol, lane]), bool(strong[pol, lane]),
                         bool(loose[pol, lane])) for best, failed, strong, loose in checks]
            turns[pol, lane], erase[pol, lane] = slip_decisions(outcomes, tx.format_code(config.fmt) != 0)
    per_symbol = np.repeat(turns, period, axis=-1)
    slot_erase = np.repeat(erase, period, axis=-1)

    # the guard segment before a turn change, and the slots the skew fir reaches from the change
    for segment in range(segments - 1):
        change = (turns[..., segment] != turns[..., segment + 1])[..., None]
        closing = (segment + 1) * period
        if segment >= 1:
            slot_erase[..., (segment - 1) * period:segment * period] |= change
        slot_erase[..., closing:closing + 3] |= change
        if segment + 2 < segments:
            slot_erase[..., closing + period:closing + period + 3] |= change & erase[..., segment + 1, None]
        if segment >= 2:
            slot_erase[..., (segment - 1) * period - 2:(segment - 1) * period] |= change
    return turn(p2, q2, per_symbol), slot_erase, turns, foreign


def shifted_lanes(foreign, last_end):
    """Lanes erased whole because a symbol shift may have moved them: one of the next two lanes shows foreign pilots,
    or for the last lane the lane itself or the phase part of its end check."""
    foreign = foreign.any(axis=0)
    whole = np.zeros(foreign.shape, dtype=bool)
    whole[:-1] = foreign[1:]
    whole[:-2] |= foreign[2:]
    whole[-1] = foreign[-1] or bool(last_end.any())
    return whole


def turns_before_unclean(turns, slot_erase, period):
    """Slots of a lane from the new turn of its first change of turn on, unless the next lane has no erased slot, and
    of the last lane after any change, because a symbol shift can mimic a slip."""
    clean = ~slot_erase.any(axis=(0, 2))
    unclean_next = np.concatenate([~clean[1:], [True]])
    after = np.zeros(turns.shape, dtype=bool)
    after[..., 1:] = np.logical_or.accumulate(turns[..., 1:] != turns[..., :-1], axis=-1)
    return np.repeat(after & unclean_next[None, :, None], period, axis=-1)


def end_check(theta, angle, turns, next_head, fmt):
    """Lanes whose phase at the last symbol, theta - angle - T pi/2, lies END_BOUND of the format or more from the head
    phase that follows. next_head: (POLS, LANES) head phase after each lane."""
    difference = np.angle(np.exp(1j * (next_head - theta + angle + turns[..., -1] * np.pi / 2)))
    fail = np.abs(difference) >= END_BOUND[tx.format_code(fmt)]
    return fail, difference


def run_skew(x, erase, accumulators, state, settings, config):
    # one superframe of one polarization, slots filtered beat by beat with taps that lag the updates by seven beats
    lanes = config.lanes
    m = config.m
    step = 2.0 ** (tx.grid_shift(config.fmt) - settings.skew_mu_shift - 10)
    count = x.size
    rails = np.stack([x.real, x.imag])
    padded = np.concatenate([np.zeros((2, SKEW_CENTER)), rails, np.zeros((2, SKEW_CENTER))], axis=1)
    output = np.empty(count, dtype=complex)
    adapt = not settings.skew_freeze and "skew" not in settings.genie
    pending = state.setdefault("pending", [])
    if not adapt:
        pending.clear()

    for beat in range(count // lanes):
        start = beat * lanes
        windows = np.stack([padded[:, start + SKEW_TAPS - 1 - t:start + lanes + SKEW_TAPS - 1 - t]
                            for t in range(SKEW_TAPS)], axis=1)
        out = np.einsum("dt,dtn->dn", accumulators, windows)
        output[start:start + lanes] = out[0] + 1j * out[1]

        slot = 8 * (beat % (lanes // 8)) + 4
        if adapt:
            if erase[start + slot]:
                pending.append(np.zeros_like(accumulators))
            else:
                decision = slice_grid(out[0, slot] + 1j * out[1, slot], m)
                sign = np.sign([decision.real - out[0, slot], decision.imag - out[1, slot]])
                neighbours = slice_grid(windows[0, :, slot] + 1j * windows[1, :, slot], m)
                pending.append(step * sign[:, None] * np.stack([neighbours.real, neighbours.imag]))
            while len(pending) > 6:
                accumulators += pending.pop(0)
    return output


def max_log_llr(v, m, variance):
    levels = tx.component_levels(m)
    labels = tx.component_to_bits(levels, m)
    llr = []
    for component in (v.real, v.imag):
        distance = (component[..., None] - levels) ** 2
        for position in range(m):
            one = labels[:, position] == 1
            llr.append((distance[..., one].min(axis=-1) - distance[..., ~one].min(axis=-1)) / variance)
    return np.stack(llr, axis=-1)


def run(received, settings=None, skip=0):
    settings = settings or Settings()
    case = received.case
    configs = [frame.config for frame in received.frames]
    x = received.grid_input()
    lanes = case.lanes

    w0 = effective_matrices(received)
    targets = [symmetric_target(w0[pol]) for pol in range(2)]
    rotation = np.array([target[1] for target in targets])
    if "c" in settings.genie:
        c = np.stack([target[0] for target in targets])
    elif settings.c_init is not None:
        c = np.array(settings.c_init, dtype=float).reshape(2, 2, 2)
    else:
        c = np.stack([np.eye(2)] * 2)
    iq = {"c": c, "steps": [None, None], "history": [c.copy()]}

    skews = channel.per_pol(case.skew)
    if "skew" in settings.genie:
        taps = np.stack([skew_inverse(skews[pol]) for pol in range(2)])
    else:
        taps = np.zeros((2, 2, SKEW_TAPS))
        taps[..., SKEW_CENTER] = 1.0
    skew_state = [{}, {}]

    frequency = None
    derotation = 0.0
    integrator_mean = np.zeros(2)
    previous_mean = np.zeros(2)
    trend = np.zeros(2)
    lane_sample = np.zeros((2, lanes))
    lost = np.zeros((2, lanes), dtype=bool)
    suspect = np.zeros((2, lanes), dtype=bool)
    quiet = np.zeros((2, lanes), dtype=bool)
    departed = np.zeros((2, lanes), dtype=bool)
    restarted = np.zeros((2, lanes), dtype=bool)
    prior = departed
    last_lane_end = np.zeros(2, dtype=bool)
    variance = None
    turns_all, outputs, end_differences = [], [], []
    bits_out, llr_out, erased_out, data_out = [], [], [], []
    errors = counted = kept_errors = kept = 0
    start = received.offset

    for index, config in enumerate(configs):
        count = config.symbols
        s = config.s
        m = config.m
        r = x[:, start:start + count]
        pilot_mask = tx.pilot_mask(s, config.p)
        pilots, _, _ = tx.pilot_values(config)
        pilots = pilots.reshape(2, lanes, int(pilot_mask.sum()))
        pilot_grid = np.zeros((2, lanes, s), dtype=complex)
        pilot_grid[..., pilot_mask] = pilots
        head_pilots = pilots[..., :tx.HEAD_PILOTS]
        heads = r.reshape(2, lanes, s)[..., :tx.HEAD_PILOTS]
        symbol = np.arange(count)

        # frequency word, heads up to the close beat 48 beats before the end
        closed = np.arange(lanes) * s // lanes < s - FOE_CLOSE_BEATS
        estimate = foe_estimate(heads[:, closed], head_pilots[:, closed])
        change = 0.0
        if "foe" in settings.genie:
            phase = received.carrier[start:start + count]
        else:
            if frequency is None:
                frequency = np.clip(estimate, -FOE_LIMIT, FOE_LIMIT)
            elif settings.foe_track:
                updated = frequency + np.angle(np.exp(1j * (window_estimate - frequency))) / 2**settings.foe_shift
                updated = np.clip(updated, -FOE_LIMIT, FOE_LIMIT)
                change = updated - frequency
                frequency = updated
            phase = derotation + frequency * symbol
            derotation = (derotation + frequency * count) % (2 * np.pi)
        window_estimate = estimate
        derotated = (r * np.exp(-1j * phase)).reshape(2, lanes, s)
        phase_lanes = phase.reshape(lanes, s)

        # head phase and integrator seed
        pilots_kept, middle = head_products(heads, head_pilots, 0.0 if "foe" in settings.genie else frequency)
        raw_angle = np.angle(np.sum(pilots_kept, axis=-1))
        if "foe" in settings.genie:
            head_phase = np.angle(np.sum(head_products(derotated[..., :tx.HEAD_PILOTS], head_pilots)[0], axis=-1))
        else:
            head_phase = raw_angle - phase_lanes[:, 0] - middle * frequency
        # each lane from its own sample plus the trend of the lane mean over one period
        continues = index > 0 and s == configs[index - 1].s
        seed = np.zeros((2, lanes)) if index == 0 else lane_sample + trend[:, None] - change
        # a lane far from its group starts from the group median
        seed = np.where(restarted, group_medians(lane_sample) + trend[:, None] - change, seed)
        # a lane flagged in every segment but the last restarts from the estimate of its own window, and so does a
        # lane of a group with half its lanes or more far off, whose median lies between the clusters
        windowed = np.zeros((2, lanes), dtype=bool)
        if index > 0 and "foe" not in settings.genie:
            target = np.clip(estimate, -FOE_LIMIT, FOE_LIMIT)
            windowed = lost | (restarted & unsettled_lanes(restarted))
            seed = np.where(windowed, target - frequency, seed)
        previous_mean = integrator_mean - change

        true_residual = None
        if {"pll", "bps"} & settings.genie:
            true_residual = (received.theta[start:start + count].reshape(lanes, s) - phase_lanes)[None] \
                - rotation[:, None, None]
        genie_theta = true_residual if "pll" in settings.genie else None

        end = {}
        y, c_symbol, lane_sample = run_pll(derotated, head_phase, seed, iq, settings, config, genie_theta, end)
        integrator_mean = lane_sample.mean(axis=1)
        held = trend
        prior, departed = departed, departed_lanes(lane_sample, config, settings.ki_shift)
        restarted = restarted_lanes(lane_sample, config, settings.ki_shift)
        drift_flags = (departed & prior) | (departed & far_lanes(lane_sample)) | unsettled_lanes(departed)
        # slope across the lanes until two seeded superframes have passed
        if index < 2 and lanes >= SLOPE_LANES:
            half = lanes // 2
            trend = 2 * (lane_sample[:, half:].mean(axis=1) - lane_sample[:, :half].mean(axis=1))
        elif continues:
            trend = integrator_mean - previous_mean
        elif index > 0:
            trend = trend * s / configs[index - 1].s
        # the jump of a restart from the window target is no change of the carrier
        trend = np.where(windowed.any(axis=1), held, trend)

        # phase search and slips
        c_lanes = np.moveaxis(c_symbol, 0, 1)[:, None]
        genie_angle = None
        if "bps" in settings.genie:
            genie_angle = np.angle(derotated * np.conj(y)) - true_residual
        p2, q2 = run_bps(y, c_lanes, settings, m, genie_angle, end)
        if "bps" in settings.genie:
            corrected, erase, turns, foreign = p2, np.zeros(p2.shape, dtype=bool), None, None
        else:
            corrected, erase, turns, foreign = run_slip(p2, q2, pilot_grid, config)
        turns_all.append(turns)

        # end check against the next head, the first head of the next superframe for the last lane
        if turns is not None and not {"pll", "bps"} & settings.genie:
            following = head_phase.copy()
            following[:, :-1] = head_phase[:, 1:]
            last_known = index + 1 < len(configs)
            if last_known:
                next_pilots = tx.pilot_values(configs[index + 1])[0][:, :tx.HEAD_PILOTS]
                next_heads = x[:, start + count:start + count + tx.HEAD_PILOTS]
                if "foe" in settings.genie:
                    next_carrier = received.carrier[start + count:start + count + tx.HEAD_PILOTS]
                    following[:, -1] = np.angle(np.sum(head_products(next_heads * np.exp(-1j * next_carrier),
                                                                     next_pilots)[0], axis=-1))
                else:
                    # the word of the next superframe is not known yet, and its change moves h only by the mean pilot
                    # position times the change
                    pilots_kept, middle = head_products(next_heads, next_pilots, frequency)
                    following[:, -1] = np.angle(np.sum(pilots_kept, axis=-1)) - derotation - middle * frequency
            end_fail, difference = end_check(end["theta"], end["angle"], turns, following, config.fmt)
            if not last_known:
                end_fail[:, -1] = False
            last_end = end_fail[:, -1].copy()
            end_differences.append(difference)
            slot_erase = erase.reshape(2, lanes, s)
            lock, suspect, quiet = held_lock_flags(end["errors"], config, suspect, quiet, index == 0)
            lost = lock_flags(end["errors"], config)[..., :-1].all(axis=-1)
            slot_erase[..., :s - config.p] |= np.repeat(lock[..., :-1], config.p, axis=-1)
            slot_erase |= turns_before_unclean(turns, slot_erase, config.p)
            end_fail |= lock[..., -1] | drift_flags
            slot_erase[..., max(s - 2 * config.p - 2, 0):] |= end_fail[..., None]
            slot_erase[..., 1:, :3] |= end_fail[..., :-1, None]
            slot_erase[:, 0, :3] |= last_lane_end[:, None]
            last_lane_end = end_fail[:, -1].copy()
            # a qpsk lane that does not track explains its own failed pilots
            if tx.format_code(config.fmt) == 0:
                foreign = foreign & ~lock[..., :-1].all(axis=-1)
            slot_erase |= shifted_lanes(foreign, last_end)[None, :, None]

        # natural order, skew equalizers
        natural = corrected.reshape(2, count)
        erase = erase.reshape(2, count)
        for pol in range(2):
            natural[pol] = run_skew(natural[pol], erase[pol], taps[pol], skew_state[pol], settings, config)
        outputs.append(natural)

        # demapper, noise from the first half of the previous superframe
        pilot_slots = np.tile(pilot_mask, lanes)
        pilot_flat = pilot_grid.reshape(2, count)
        used = pilot_slots[None] & ~erase
        used[:, count // 2:] = False
        if variance is None:
            default = settings.noise_default if settings.noise_default is not None else 64.0
            noise = np.full(2, default / 4.0 ** tx.grid_shift(config.fmt))
        else:
            noise = variance
        llr = np.stack([max_log_llr(natural[pol], m, 2 * noise[pol]) for pol in range(2)])
        for pol in range(2):
            if used[pol].any():
                variance = noise.copy() if variance is None else variance
                variance[pol] = np.mean(np.abs(natural[pol, used[pol]] - pilot_flat[pol, used[pol]]) ** 2) / 2

        hard = (llr < 0).astype(np.uint8)
        sent = received.bits[:, start:start + count, :2 * m]
        data = ~pilot_slots
        if index >= skip:
            wrong = np.sum(hard != sent, axis=-1)
            errors += int(wrong[:, data].sum())
            counted += int(data.sum()) * 2 * 2 * m
            keep = data[None] & ~erase
            kept_errors += int(wrong[keep].sum())
            kept += int(keep.sum()) * 2 * m
        bits_out.append(hard)
        llr_out.append(llr)
        erased_out.append(erase)
        data_out.append(data)
        start += count

    return Result(np.concatenate(bits_out, axis=1), np.concatenate(llr_out, axis=1),
                  np.concatenate(erased_out, axis=1), np.concatenate(data_out), errors, counted, kept_errors, kept,
                  np.stack(iq["history"]), iq["c"], taps, turns_all, np.concatenate(outputs, axis=1), end_differences)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case")
    parser.add_argument("--superframes", type=int)
    parser.add_argument("--lanes", type=int)
    parser.add_argument("--snr", type=float)
    parser.add_argument("--skip", type=int, default=1)
    args = parser.parse_args()
    overrides = {key: value for key, value in (("superframes", args.superframes), ("lanes", args.lanes),
                                                ("snr_db", args.snr)) if value is not None}
    case = channel.Case.load(args.case, **overrides)
    result = run(channel.run(case), Settings(**case.model), skip=args.skip)
    print(f"{case.name}: BER {result.ber:.4e} ({result.errors} of {result.counted} bits), "
          f"erased {result.erased.mean():.4f}, BER of unerased slots {result.ber_unerased:.4e}")
    for pol, name in enumerate("XY"):
        print(f"C {name}: " + " ".join(f"{value:+.5f}" for value in result.c_final[pol].ravel()))


if __name__ == "__main__":
    main()

import numpy as np

from .fixed import HEAD_PILOTS, lfsr_step, pilot_positions

# Pass margin per format in input lsbs. A QPSK pilot needs both components off the axes, because the zero pilots
# of a lost signal would otherwise pass.
PASS_MARGIN = (1, 48, 64)
# A passing QPSK pilot also needs this sum of its two components on the pilot's side, half the pilot level, so that
# the weak noise of a lost signal fails. A larger margin would fail far more pilots of true noise at 9.8 dB.
PASS_SUM = (32, 0, 0)
# a passing pilot at least this far on its side cannot have been turned by noise
GUARD_MARGIN = (24, 48, 64)
# A passing 64-QAM pilot whose components differ in magnitude by this much is turned by 12.4 degrees or more, which
# takes the outer points next to it out of their decision regions.
LOOSE_BOUND = (None, None, 48)
# the loose pilots and the 64-QAM end bounds, off only for measurements
tight = True
# 64-QAM drift bounds: walk of the BPS angle in 1/512 turn with BPS.NARROW clear and set, and the least ratio of the
# mean misfit of a segment to the reference of its polarization, 27/20
WALK_BOUND = (64, 32)
FIT_RATIO = (27, 20)
# Least excess of that mean over the reference mean. It decides below a reference mean of about 34, where a segment
# spreads too widely for the ratio alone.
FIT_FLOOR = 12
# Lanes whose misfit makes the reference. At every segment close their REFERENCE_DROP largest and smallest segment
# sums are left out, so that one or two lanes without signal do not raise the reference.
REFERENCE_LANES = 8
REFERENCE_DROP = 2
# the drift rule, off only for measurements
drift_rule = True


def pilot_reference(sb_lfsr, s, p, fmt, g, outer):
    """Known pilots of every lane: (POLS, LANES, count, 2) at the pilot positions of one sub-block."""
    positions = np.flatnonzero(pilot_positions(s, p))
    state = np.asarray(sb_lfsr, dtype=np.int64).copy()
    bits = np.empty((positions.size, 4) + state.shape, dtype=np.int64)
    for index in range(positions.size):
        for b in range(4):
            state = lfsr_step(state)
            bits[index, b] = state & 1
    level = (2 * bits - 1) * (outer << g)
    reference = np.stack([level[:, 0:2], level[:, 2:4]])
    return positions, np.moveaxis(reference, -1, 1)


def pilot_turns(p, q, reference, fmt, margin=PASS_MARGIN):
    candidates = np.stack([p, q, -p, -q])
    error = np.abs(candidates - reference[None]).sum(axis=-1)
    turn = np.argmin(error, axis=0)
    chosen = np.take_along_axis(candidates, turn[None, ..., None], axis=0)[0]
    side = chosen * np.sign(reference)
    passed = np.all(side >= margin[fmt], axis=-1) & (side.sum(axis=-1) >= PASS_SUM[fmt])
    return turn, passed


def pilot_strong(p, q, reference, fmt):
    """Pilots that pass with the guard margin."""
    return pilot_turns(p, q, reference, fmt, GUARD_MARGIN)[1]


def pilot_loose(p, q, reference, fmt):
    """Passing pilots whose chosen candidate has components that differ in magnitude by LOOSE_BOUND or more, none
    outside 64-QAM."""
    turn, passed = pilot_turns(p, q, reference, fmt)
    if LOOSE_BOUND[fmt] is None or not tight:
        return np.zeros_like(passed)
    candidates = np.stack([p, q, -p, -q])
    chosen = np.take_along_axis(candidates, turn[None, ..., None], axis=0)[0]
    spread = np.abs(np.abs(chosen[..., 0]) - np.abs(chosen[..., 1]))
    return passed & (spread >= LOOSE_BOUND[fmt])


def agree(turn, passed, first, second):
    """Pilots first and second (index arrays or ints along the last axis) both pass with the same turn."""
    def pick(values, index):
        index = np.broadcast_to(np.asarray(index), values.shape[:-1])
        return np.take_along_axis(values, index[..., None], axis=-1)[..., 0]
    return pick(passed, first) & pick(passed, second) & (pick(turn, first) == pick(turn, second))


def foreign_pilots(turn, passed, strong, head_turn, head_pass, qam):
    """Lanes (POLS, LANES) whose head decision failed or whose in-body pilots hold one that no noise would give: in
    QPSK a pilot that passes with the guard margin in another turn than the head decision, in 16-QAM and 64-QAM a
    pilot that does not pass with the head turn. turn, passed, strong: in-body pilots (..., N - 1)."""
    same = turn == np.asarray(head_turn)[..., None]
    foreign = (passed & strong & ~same) if not qam else ~(passed & same)
    return ~np.asarray(head_pass, dtype=bool) | foreign.any(axis=-1)


def foreign_tracking(foreign, lock, qam):
    """Foreign flags (POLS, LANES) without the lanes that do not track. In QPSK a lane whose lock detector flagged
    every segment before the last one explains its failed pilots by its own phase, so it raises no foreign flag. A
    shifted lane pulls in from the head phase of data and is flagged in its first segments only. The flag of the last
    segment comes after the last side write and takes no part."""
    foreign = np.asarray(foreign, dtype=bool)
    if qam:
        return foreign.copy()
    return foreign & ~np.asarray(lock, dtype=bool)[..., :-1].all(axis=-1)


def segment_turns(turn, passed, strong=None):
    """Turn and erasure of every segment from its opening and closing pilots, last segment from its opening pilot
    when that passes. A segment after segment 0 that takes a new turn from a weak opening pilot is erased."""
    segments = turn.shape[-1]
    if strong is None:
        strong = np.ones_like(passed)
    applied = np.zeros_like(turn)
    erase = np.zeros_like(passed)
    previous = np.zeros(turn.shape[:-1], dtype=turn.dtype)
    for segment in range(segments):
        if segment < segments - 1:
            clean = agree(turn, passed, segment, segment + 1)
            applied[..., segment] = np.where(clean, turn[..., segment], previous)
            erase[..., segment] = ~clean
            if segment > 0:
                erase[..., segment] |= (applied[..., segment] != previous) & ~strong[..., segment]
        else:
            # a failed last pilot has an arbitrary turn and keeps the previous one
            applied[..., segment] = np.where(passed[..., segment], turn[..., segment], previous)
            erase[..., segment] = ~passed[..., segment] | (turn[..., segment] != previous)
        previous = applied[..., segment]
    return applied, erase


def tail_cut(turn, passed, qam):
    """First segment of the erased tail of every sub-block, or the segment count when nothing is cut."""
    segments = turn.shape[-1]
    shape = turn.shape[:-1]
    reference = np.zeros(shape, dtype=np.int64)
    anomaly = np.full(shape, segments, dtype=np.int64)
    found = np.zeros(shape, dtype=bool)
    for pilot in range(1, segments):
        matches = agree(turn, passed, pilot, reference)
        lone = np.zeros(shape, dtype=bool)
        if qam and pilot < segments - 1:
            lone = agree(turn, passed, pilot + 1, reference)
        searching = ~found
        reference = np.where(searching & matches, pilot, reference)
        new = searching & ~matches & ~lone
        anomaly = np.where(new, pilot, anomaly)
        found |= new

    # a turn change stands only when at least two later pilots and every later pilot confirm it
    confirmed = found & (anomaly < segments - 2)
    start = np.minimum(anomaly, segments - 1)
    confirmed &= np.take_along_axis(passed, start[..., None], axis=-1)[..., 0]
    for pilot in range(2, segments):
        later = pilot > anomaly
        confirmed &= ~later | agree(turn, passed, pilot, start)
    return np.where(found & ~confirmed, anomaly - 1, segments)


def reference_shape(lanes):
    """Reference lanes and the segment sums of them that each segment close keeps, for a block of lanes."""
    group = min(REFERENCE_LANES, lanes)
    drop = REFERENCE_DROP * group // REFERENCE_LANES if group >= 4 else 0
    return group, group - 2 * drop


def fit_reference(fit, p):
    """Misfit reference (POLS,) of a superframe. fit: (POLS, LANES, S). Each segment of P symbols sums the misfit
    of lanes 0 to REFERENCE_LANES - 1, and the kept segment sums of reference_shape, those in the middle of the
    ranking, are added over every segment."""
    fit = np.asarray(fit, dtype=np.int64)
    group, keep = reference_shape(fit.shape[1])
    drop = (group - keep) // 2
    pols, _, s = fit.shape
    sums = fit[:, :group].reshape(pols, group, s // p, p).sum(axis=-1)
    return np.sort(sums, axis=1)[:, drop:group - drop].sum(axis=(1, 2))


def misfit_bounds(reference, s, p, m, keep):
    """Least 20 F_s that drifts an inner segment and segment 0 or N - 1, per polarization. The inner bound is the
    larger of ceil(27 R / 2^k) and 20 (ceil(R / 2^k) + FIT_FLOOR P) with 2^k = keep S / P, so that the mean misfit of
    the segment is FIT_RATIO times the mean of the reference and FIT_FLOOR above it. The BPS window of the M/2 symbols
    next to either end of the sub-block is clipped, so an edge segment sums about 1 - M / (8 P) of the misfit of an
    inner one, and its bound is the inner one less floor(bound M / (8 P))."""
    level = np.asarray(reference, dtype=np.int64)
    scale = keep * s // p
    ratio = -(-FIT_RATIO[0] * level // scale)
    floor = FIT_RATIO[1] * (-(-level // scale) + FIT_FLOOR * p)
    inner = np.maximum(ratio, floor)
    return inner, inner - inner * m // (8 * p)


def drift(angle, fit, s, p, fmt, narrow, m, reference):
    """64-QAM segments (POLS, LANES, N) whose lane turns or misfits inside them. The walk is the distance of the
    BPS angle (POLS, LANES, S) from its value at the opening pilot, over the symbols up to the closing pilot or S - 1.
    The misfit sum adds fit (POLS, LANES, S) over the P symbols of the segment. A segment drifts when its walk reaches
    WALK_BOUND, or when its misfit sum reaches its bound of misfit_bounds from reference (POLS,), the fit_reference
    of the superframe before over its kept segment sums, and the BPS window M. Without a reference only the walk
    judges."""
    angle = np.asarray(angle, dtype=np.int64)
    fit = np.asarray(fit, dtype=np.int64)
    segments = s // p
    flags = np.zeros(angle.shape[:-1] + (segments,), dtype=bool)
    if fmt != 2 or not drift_rule:
        return flags
    walk_bound = WALK_BOUND[int(bool(narrow))]
    keep = reference_shape(angle.shape[1])[1]
    if reference is not None:
        inner, edge = misfit_bounds(reference, s, p, m, keep)
    for segment in range(segments):
        start = segment * p
        stop = min(start + p + 1, s)
        offset = (angle[..., start:stop] - angle[..., start:start + 1]) % 512
        flags[..., segment] = ((offset >= walk_bound) & (offset <= 512 - walk_bound)).any(axis=-1)
        if reference is not None:
            bound = edge if segment in (0, segments - 1) else inner
            total = fit[..., start:start + p].sum(axis=-1)
            flags[..., segment] |= FIT_RATIO[1] * total >= bound[:, None]
    return flags


def run(p, q, sb_lfsr, cfg, s, events=None, drifted=None):
    """p, q: BPS output (POLS, LANES, S, 2); returns turn and erase per (POLS, LANES, segment). drifted, when given,
    holds the drift flags of every segment (drift), of which segments 0 to N - 2 join the segment erasure and the last
    one is erased on readout (xpose_out.readout). events, when given,
    receives seg_erased, the erasure events that lds_slip counts: segments erased by the segment rule and lanes whose
    cut is below the segment count, segment_erase, the erasure of the segment rule alone, and foreign, the lanes
    whose pilots show a symbol shift (foreign_pilots)."""
    positions, reference = pilot_reference(sb_lfsr, s, cfg.p, cfg.fmt, cfg.g, cfg.outer)
    turn, passed = pilot_turns(p[:, :, positions], q[:, :, positions], reference, cfg.fmt)
    strong = pilot_strong(p[:, :, positions], q[:, :, positions], reference, cfg.fmt)
    loose = pilot_loose(p[:, :, positions], q[:, :, positions], reference, cfg.fmt)

    # head vote
    votes = np.stack([((turn[..., :HEAD_PILOTS] == k) & passed[..., :HEAD_PILOTS]).sum(axis=-1) for k in range(4)])
    head_turn = np.argmax(votes, axis=0)
    head_pass = votes.max(axis=0) >= 3

    segments = s // cfg.p
    opening_turn = np.concatenate([head_turn[..., None], turn[..., HEAD_PILOTS:]], axis=-1)
    opening_pass = np.concatenate([head_pass[..., None], passed[..., HEAD_PILOTS:]], axis=-1)
    assert opening_turn.shape[-1] == segments

    opening_strong = np.concatenate([np.ones_like(head_pass)[..., None], strong[..., HEAD_PILOTS:]], axis=-1)

    # a loose pilot counts as failed in the segment rule only
    opening_loose = np.concatenate([np.zeros_like(head_pass)[..., None], loose[..., HEAD_PILOTS:]], axis=-1)
    applied, erase = segment_turns(opening_turn, opening_pass & ~opening_loose, opening_strong)
    if drifted is not None:
        erase[..., :-1] |= np.asarray(drifted, dtype=bool)[..., :-1]
    cut = tail_cut(opening_turn, opening_pass, cfg.fmt != 0)
    if events is not None:
        events["seg_erased"] = int(erase.sum()) + int((cut < segments).sum())
        if drifted is not None:
            events["seg_erased"] += int(np.asarray(drifted, dtype=bool)[..., -1].sum())
        events["segment_erase"] = erase.copy()
        events["foreign"] = foreign_pilots(turn[..., HEAD_PILOTS:], passed[..., HEAD_PILOTS:],
                                           strong[..., HEAD_PILOTS:], head_turn, head_pass, cfg.fmt != 0)
    erase |= np.arange(segments) >= cut[..., None]
    return applied, erase


def lock_erase(erase, lock):
    """The lock flags of the PLL lanes: segments 0 to N - 2 join the segment erasure, and the last segment goes with
    the end write as a failed end check of its lane, the last lane included."""
    lock = np.asarray(lock, dtype=bool)
    erase = erase.copy()
    erase[..., :-1] |= lock[..., :-1]
    return erase, lock[..., -1].copy()


# failing end sums per format, from 7/64 turn in 64-QAM
END_LOW = (64, 64, 56)
END_HIGH = (448, 448, 456)


def end_sum(pll_end, bps_angle, turn):
    """e per (POLS, LANES) from D, B of the last symbol and the applied turn of the last segment."""
    return (np.asarray(pll_end) + np.asarray(bps_angle) + 128 * np.asarray(turn)[..., -1]) % 512


def end_fails(e, fmt):
    e = np.asarray(e)
    fmt = fmt if tight else 0
    return (e >= END_LOW[fmt]) & (e < END_HIGH[fmt])


def end_check(pll_end, bps_angle, turn, next_head, fmt):
    """Failed end checks per (POLS, LANES). next_head is ph of the head phase that gives the tail status, per
    polarization, or None when there is none, in which case the last lane does not fail by this rule."""
    e = end_sum(pll_end, bps_angle, turn)
    fail = end_fails(e, fmt)
    if next_head is None:
        fail[:, -1] = False
    else:
        fail[:, -1] = end_fails((e[:, -1] + np.asarray(next_head)) % 512, fmt)
    return fail

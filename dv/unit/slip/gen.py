#!/usr/bin/env python3
"""Stimulus and expected side-table writes for the slip testbench, from the lds_slip unit chapter."""

import os
import sys

import numpy as np

LANES = 4
POLS = 2
S_MAX = 512
PQ_W = 12
SEG_W = 4
WRITE_DELAY = 3

GRID = {0: 6, 1: 5, 2: 4}
BITS = {0: 1, 1: 2, 2: 3}
OUTER = {0: 1, 1: 3, 2: 7}
P_OF = {0: 32, 1: 64, 2: 128}
PASS_MARGIN = {0: 1, 1: 48, 2: 64}
PASS_SUM = {0: 32, 1: 0, 2: 0}
GUARD_MARGIN = {0: 24, 1: 48, 2: 64}
LOOSE = {2: 48}
END_BOUNDS = {0: (64, 448), 1: (64, 448), 2: (56, 456)}
# 64-QAM drift bounds: walk of the BPS angle in 1/512 turn by BPS.NARROW, and the least ratio 27/20 of the mean
# misfit of a segment to the mean of the reference lanes over the superframe before
WALK = {0: 64, 1: 32}
FIT_RATIO = (27, 20)
FIT_FLOOR = 12
REF_LANES = min(LANES, 8)
# the largest and smallest segment sums of the reference lanes that every segment close leaves out
REF_DROP = REF_LANES // 4 if REF_LANES >= 4 else 0
REF_KEEP = REF_LANES - 2 * REF_DROP
FIT_W = 7
FIT_MAX = (1 << FIT_W) - 1
# Misfit range of a lane without misfit events, where no segment reaches its bound. Near 4 the floor decides the
# bound, and near 42 the ratio does.
QUIET = {"drift_ratio": (40, 45), "drift_edge_ratio": (40, 45)}


def lfsr4(state):
    bits = []
    for _ in range(4):
        new = ((state >> 14) ^ (state >> 13)) & 1
        state = ((state << 1) | new) & 0x7FFF
        bits.append(new)
    return state, bits


def pilot_positions(n, period):
    return [0, 1, 2, 3] + list(range(period, n, period))


def slicer(z, fmt):
    g = GRID[fmt]
    lim = ((1 << BITS[fmt]) - 1) << g
    d = ((z >> (g + 1)) * 2 + 1) << g
    return max(-lim, min(lim, d))


def check_pilot(p, q, target, fmt):
    """p, q: (I, Q) of p'' and q''; target: (I, Q). Returns (turn, pass, chosen candidate)."""
    cands = [(p[0], p[1]), (q[0], q[1]), (-p[0], -p[1]), (-q[0], -q[1])]
    dists = [abs(c[0] - target[0]) + abs(c[1] - target[1]) for c in cands]
    turn = int(np.argmin(dists))
    c = cands[turn]
    side = [c[dim] * np.sign(target[dim]) for dim in (0, 1)]
    ok = min(side) >= PASS_MARGIN[fmt] and sum(side) >= PASS_SUM[fmt]
    return turn, ok, c


def loose(c, fmt):
    """A 64-QAM candidate whose components differ in magnitude by the loose bound or more."""
    return fmt in LOOSE and abs(abs(c[0]) - abs(c[1])) >= LOOSE[fmt]


def strong(c, target, fmt):
    """The chosen candidate lies on the pilot's side by the guard margin in both components."""
    return all(c[dim] * np.sign(target[dim]) >= GUARD_MARGIN[fmt] for dim in (0, 1))


def slicer_match(c, target, fmt):
    """Slicer decision equal to the pilot, a stricter rule that a noisy pilot can fail."""
    return slicer(c[0], fmt) == target[0] and slicer(c[1], fmt) == target[1]


def fit_reference(fits, period, n):
    """fits[lane][pol][j] of one superframe: per polarization, the segment sums of the reference lanes with the
    REF_DROP largest and smallest of every segment left out, added over the segments."""
    reference = []
    for pol in range(POLS):
        total = 0
        for start in range(0, n, period):
            sums = sorted(int(np.sum(fits[lane][pol][start:start + period])) for lane in range(REF_LANES))
            total += sum(sums[REF_DROP:REF_LANES - REF_DROP])
        reference.append(total)
    return reference


def misfit_bound(reference, period, n, m):
    """Least misfit sums of an inner segment and of segment 0 or N - 1. An inner segment needs a mean both 27/20 of
    the mean of the reference and FIT_FLOOR above it: 20 sum REF_KEEP n / P >= 27 reference and
    sum REF_KEEP n / P >= reference + FIT_FLOOR REF_KEEP n, that is 20 sum >= bound with bound the larger of
    ceil(27 reference / 2^k) and 20 (ceil(reference / 2^k) + FIT_FLOOR P), 2^k = REF_KEEP n / P. An edge segment
    needs 20 sum >= bound - floor(bound M / (8 P))."""
    scale = REF_KEEP * n // period
    bound = max(-(-FIT_RATIO[0] * reference // scale), FIT_RATIO[1] * (-(-reference // scale) + FIT_FLOOR * period))
    edge = bound - bound * m // (8 * period)
    return -(-bound // FIT_RATIO[1]), -(-edge // FIT_RATIO[1])


def segment_bound(bounds, segment, count):
    """Least misfit sum of one segment from the pair of misfit_bound, or None without a reference."""
    if bounds is None:
        return None
    return bounds[1] if segment in (0, count - 1) else bounds[0]


def drift_flags(angle, fit, fmt, period, n, narrow, bounds):
    """angle[j], fit[j] of one lane and polarization. Per segment, whether its 64-QAM lane walked a bound or more
    from the angle at its opening pilot, up to its closing pilot or the last symbol, or the misfit of its own symbols
    sums to its bound of misfit_bound or more. bounds is None without a reference."""
    flags = []
    for s in range(n // period):
        bound = segment_bound(bounds, s, n // period)
        start = s * period
        stop = min(start + period, n - 1)
        walked = False
        for j in range(start, stop + 1):
            offset = (angle[j] - angle[start]) % 512
            walked |= WALK[narrow] <= offset <= 512 - WALK[narrow]
        misfit = bound is not None and sum(fit[start:start + period]) >= bound
        flags.append(fmt == 2 and (walked or misfit))
    return flags


def drift_traces(rng, events, lane, pol, fmt, period, n, narrow, bounds, quiet=(3, 6)):
    """BPS angle relative to the last symbol and misfit of every symbol of one lane and polarization. In 64-QAM the
    angle jitters within 20 units unless the lane walks, and the misfit stays quiet unless set to the bound of its
    segment plus the value of its event, or with a misfitat event to the inner or edge bound plus its value. Other
    formats get noise, which lds_slip must ignore."""
    if fmt != 2:
        return rng.integers(0, 512, n), rng.integers(0, FIT_MAX + 1, n)
    mine = [e for e in events if e[1:3] == (lane, pol)]
    walks = [e for e in mine if e[0] == "walk"]
    angle = np.zeros(n, dtype=np.int64) if walks else rng.integers(-10, 11, n)
    for _, _, _, (start, stop), (sign, delta) in walks:
        angle[start:stop] += sign * (WALK[narrow] + delta)
    fit = rng.integers(*quiet, n)
    for _, _, _, segment, value in (e for e in mine if e[0] == "level"):
        fit[segment * period:(segment + 1) * period] = value
    targets = [(e[3], segment_bound(bounds, e[3], n // period), e[4]) for e in mine if e[0] == "misfit"]
    for _, _, _, segment, (kind, delta) in (e for e in mine if e[0] == "misfitat"):
        targets.append((segment, None if bounds is None else bounds[1 if kind == "edge" else 0], delta))
    for segment, bound, delta in targets:
        start = segment * period
        total = (bound if bound is not None else 10 * period) + delta
        share, extra = divmod(total, period)
        fit[start:start + period] = share
        fit[start:start + extra] += 1
        assert fit.max() <= FIT_MAX
    return angle - angle[n - 1], fit


def slip_model(frames_pq, lfsr, fmt, period, n, drift=None):
    """frames_pq[pol][j] = (p, q) pairs of one lane. Returns writes [segment][pol] = (turn, erase), the cut per
    pol, event totals per pol (slips, fails, erased), the pilot checks {(pol, j): (turn, pass, candidate,
    target)} and the foreign flag per pol. drift[pol][segment] erases the segments before the last."""
    level = OUTER[fmt] << GRID[fmt]
    positions = pilot_positions(n, period)
    checks = {}
    state = lfsr
    for j in positions:
        state, bits = lfsr4(state)
        for pol in range(POLS):
            target = (level if bits[2 * pol] else -level, level if bits[2 * pol + 1] else -level)
            p, q = frames_pq[pol][j]
            checks[(pol, j)] = check_pilot(p, q, target, fmt) + (target,)
    segs = n // period
    writes = [[None] * POLS for _ in range(segs)]
    cuts = [segs] * POLS
    foreign = [False] * POLS
    events = [[0, 0, 0] for _ in range(POLS)]
    for pol in range(POLS):
        votes = [0, 0, 0, 0]
        for j in range(4):
            turn, ok = checks[(pol, j)][:2]
            if ok:
                votes[turn] += 1
        head_turn = max(range(4), key=lambda k: (votes[k], -k))
        head_ok = votes[head_turn] >= 3
        opening = [(head_turn, head_ok)] + [checks[(pol, s * period)][:2] for s in range(1, segs)]
        events[pol][1] += (not head_ok) + sum(1 for s in range(1, segs) if not opening[s][1])
        # the segment rule takes a loose pilot as failed, the tail rule and the foreign flag do not
        segment_opening = [(head_turn, head_ok)] + [
            (checks[(pol, s * period)][0], checks[(pol, s * period)][1] and not loose(checks[(pol, s * period)][2], fmt))
            for s in range(1, segs)]
        applied_prev = 0
        for s in range(segs):
            k_open, ok_open = segment_opening[s]
            if s < segs - 1:
                clean = same(segment_opening[s], segment_opening[s + 1])
                applied = k_open if clean else applied_prev
                weak = s > 0 and not strong(*checks[(pol, s * period)][2:4], fmt)
                erase = not clean or (applied != applied_prev and weak) or bool(drift and drift[pol][s])
            else:
                applied = k_open if ok_open else applied_prev
                erase = (not ok_open) or (k_open != applied_prev)
            events[pol][0] += applied != applied_prev
            events[pol][2] += erase
            writes[s][pol] = (applied, erase)
            applied_prev = applied
        cuts[pol] = tail_cut(opening, fmt != 0)
        events[pol][2] += cuts[pol] < segs
        # a failed head decision, or a body pilot that noise would not put off the head turn
        foreign[pol] = not head_ok
        for s in range(1, segs):
            turn, ok, chosen, target = checks[(pol, s * period)]
            if fmt == 0:
                foreign[pol] |= ok and strong(chosen, target, fmt) and turn != head_turn
            else:
                foreign[pol] |= not (ok and turn == head_turn)
    return writes, cuts, events, checks, foreign


def same(first, second):
    """Both outcomes pass with one turn."""
    return first[1] and second[1] and first[0] == second[0]


def tail_cut(opening, qam):
    """First segment of the erased tail, or the segment count."""
    count = len(opening)
    reference = opening[0]
    index = 1
    while index < count:
        if same(opening[index], reference):
            reference = opening[index]
        elif qam and index < count - 1 and same(opening[index + 1], reference):
            pass
        else:
            break
        index += 1
    if index == count:
        return count
    later = opening[index + 1:]
    if len(later) >= 2 and all(same(outcome, opening[index]) for outcome in later):
        return count
    return index - 1


def turn_pair(s, k):
    """BPS output of a transmitted symbol s (complex, LSB units) that needs the correction k."""
    p = s * (1j ** (-k))
    q = 1j * p
    return p, q


def quantize(v):
    return (int(np.clip(np.round(v.real), -2048, 2047)), int(np.clip(np.round(v.imag), -2048, 2047)))


# superframes: fmt, p_sel, s_half, noise, events; an event is (kind, lane, pol, symbol, value)
#   step: from symbol on, the output needs the correction value (a turn)
#   wrongpilot: the pilot at symbol carries a corner turned by value
#   badpilot: the pilot at symbol carries the data point of magnitudes value = (I, Q) in grid units
#   noisypilot: the pilot at symbol is pulled towards the origin by value = (I, Q) in LSBs, without further noise
#   edgepilot: component value[0] of the pilot at symbol lies value[1] LSBs beyond the pass margin, without noise
#   guardpilot: component value[0] of the pilot at symbol lies value[1] LSBs beyond the guard margin, without noise
#   pilotturn: the pilot at symbol reads the turn value
#   qpskfail: p'' and q'' of the pilot at symbol are equal and one component is just on the wrong side
#   endsum: the end check of the lane and polarization sums to value (symbol unused)
#   silence: p'' and q'' are zero from symbol up to value, or to the end of the sub-block when value is None
#   faint: from symbol up to value[0], or to the end when None, both components of p'' have magnitudes of 1 to
#     value[1] with random signs and q'' is p'' turned by a quarter turn
#   walk: the BPS angle lies value = (sign, d) times the walk bound plus d away from symbol[0] to symbol[1] - 1
#   misfit: the misfit of segment symbol sums to its bound from the reference plus value
#   level: the misfit of every symbol of segment symbol is value
# A superframe may add BPS.NARROW after its events.
# Without endsum, the end sum is the quarter turns that the last symbol still needs after the applied turn, plus
# noise within 40 units.
CASES = {
    "step": [
        (1, 1, 1, 0.1, [("step", 0, 0, 100, 1), ("step", 1, 1, 40, 3), ("step", 2, 0, 150, 2)]),
        (2, 0, 0, 0.05, [("step", 3, 1, 300, 1), ("step", 0, 1, 65, 3)]),
        (0, 2, 0, 0.2, [("step", 1, 0, 200, 2)]),
    ],
    "before_pilot": [
        (1, 0, 1, 0.1, [("step", 0, 0, 63, 1), ("step", 1, 0, 31, 3), ("step", 2, 1, 127, 2)]),
        (1, 1, 0, 0.1, [("step", 3, 0, 127, 1), ("step", 1, 1, 383, 3)]),
    ],
    "wrong_pilot": [
        (1, 0, 1, 0.1, [("wrongpilot", 0, 0, 64, 1), ("wrongpilot", 1, 1, 128, 2), ("wrongpilot", 2, 0, 2, 1)]),
        (2, 1, 1, 0.05, [("wrongpilot", 3, 1, 128, 3), ("wrongpilot", 0, 0, 192, 1)]),
    ],
    "fail_pilot": [
        (1, 0, 1, 0.1, [("badpilot", 0, 0, 96, (1, 3)), ("badpilot", 1, 1, 0, (3, 1)), ("badpilot", 1, 1, 1, (1, 1)),
                        ("badpilot", 2, 0, 32, (1, 3)), ("badpilot", 3, 1, 160, (1, 1))]),
        (2, 2, 0, 0.05, [("badpilot", 3, 0, 256, (3, 7)), ("badpilot", 2, 1, 3, (1, 5)),
                         ("badpilot", 0, 1, 128, (7, 3)), ("badpilot", 1, 0, 384, (5, 3))]),
    ],
    "noisy_pilot": [
        (1, 0, 1, 0.1, [("noisypilot", 0, 0, 64, (40, 0)), ("noisypilot", 1, 1, 96, (10, 45)),
                        ("noisypilot", 2, 0, 2, (0, 44)), ("noisypilot", 3, 1, 224, (47, 47))]),
        (2, 1, 0, 0.05, [("noisypilot", 0, 1, 128, (45, 0)), ("noisypilot", 1, 0, 320, (20, 40)),
                         ("noisypilot", 2, 1, 1, (48, 48)), ("noisypilot", 3, 0, 448, (17, 33))]),
    ],
    "margin_edge": [
        (1, 0, 1, 0.1, [("edgepilot", 0, 0, 32, (0, 0)), ("edgepilot", 0, 1, 64, (1, -1)),
                        ("edgepilot", 1, 0, 96, (1, 0)), ("edgepilot", 1, 1, 160, (0, -1)),
                        ("edgepilot", 2, 0, 192, (0, 0)), ("edgepilot", 2, 1, 128, (0, -1)),
                        ("edgepilot", 3, 0, 64, (1, 0)), ("edgepilot", 3, 1, 224, (1, -1))]),
        (2, 0, 1, 0.05, [("edgepilot", 0, 1, 32, (0, 0)), ("edgepilot", 0, 0, 96, (1, -1)),
                         ("edgepilot", 1, 1, 64, (1, 0)), ("edgepilot", 1, 0, 128, (0, -1)),
                         ("edgepilot", 2, 1, 192, (0, 0)), ("edgepilot", 2, 0, 160, (1, -1)),
                         ("edgepilot", 3, 1, 224, (1, 0)), ("edgepilot", 3, 0, 32, (0, -1))]),
    ],
    "qpsk_pass": [
        (0, 0, 1, 0.25, [("edgepilot", 0, 0, 32, (0, 0)), ("edgepilot", 0, 1, 64, (1, 0)),
                         ("edgepilot", 1, 0, 96, (0, -1)), ("edgepilot", 1, 1, 2, (1, -1)),
                         ("edgepilot", 2, 0, 0, (1, 0)), ("edgepilot", 3, 1, 160, (0, 0)),
                         ("edgepilot", 2, 1, 192, (1, 0)), ("edgepilot", 1, 1, 128, (0, 0)),
                         ("edgepilot", 0, 0, 128, (1, -1)), ("edgepilot", 2, 0, 224, (0, -1)),
                         ("edgepilot", 3, 1, 64, (1, -1)), ("edgepilot", 0, 1, 192, (0, -1)),
                         ("step", 3, 0, 100, 2)]),
        (0, 1, 0, 0.25, [("edgepilot", 0, 1, 128, (0, 0)), ("edgepilot", 1, 0, 192, (1, 0)),
                         ("edgepilot", 2, 1, 256, (0, -1)), ("edgepilot", 3, 0, 320, (1, -1)),
                         ("edgepilot", 0, 0, 384, (1, 0)), ("edgepilot", 1, 1, 448, (0, 0)),
                         ("edgepilot", 3, 1, 64, (1, 0)), ("edgepilot", 3, 1, 128, (1, -1)),
                         ("edgepilot", 0, 0, 256, (0, -1)), ("edgepilot", 0, 0, 320, (0, -1)),
                         ("step", 2, 0, 300, 1)]),
    ],
    "silence": [
        (0, 0, 1, 0.2, [("silence", 0, 0, 0, None), ("silence", 0, 1, 0, None), ("silence", 1, 0, 100, None),
                        ("silence", 2, 1, 2, 130), ("silence", 3, 0, 64, 65), ("silence", 3, 1, 224, None)]),
        (0, 1, 0, 0.2, [("silence", 0, 1, 0, 4), ("silence", 1, 0, 256, None), ("silence", 1, 1, 256, None),
                        ("silence", 2, 0, 0, None), ("silence", 3, 1, 448, None)]),
        (0, 2, 0, 0.2, [("silence", 0, 0, 0, None), ("silence", 2, 1, 300, None)]),
        (1, 0, 1, 0.1, [("silence", 1, 1, 0, None), ("silence", 3, 0, 100, None)]),
        (0, 0, 1, 0.2, [("faint", 0, 0, 0, (None, 15)), ("faint", 1, 1, 60, (None, 12)), ("faint", 2, 0, 30, (130, 8)),
                        ("faint", 3, 1, 62, (127, 3)), ("faint", 3, 0, 190, (None, 5))]),
        (0, 1, 0, 0.2, [("faint", 0, 1, 0, (None, 15)), ("faint", 1, 0, 250, (None, 10)), ("faint", 2, 1, 62, (70, 2)),
                        ("faint", 3, 0, 120, (330, 15))]),
    ],
    "guard": [
        (0, 0, 0, 0.1, [("step", 0, 0, 100, 1), ("guardpilot", 0, 0, 128, (0, -1)),
                        ("step", 1, 1, 200, 3), ("guardpilot", 1, 1, 224, (1, 0)),
                        ("step", 2, 0, 40, 2), ("guardpilot", 2, 0, 64, (0, -20)),
                        ("step", 3, 1, 300, 1), ("guardpilot", 3, 1, 320, (1, 5))]),
        (0, 1, 1, 0.1, [("step", 0, 1, 70, 3), ("guardpilot", 0, 1, 128, (1, -10)),
                        ("step", 1, 0, 10, 1), ("guardpilot", 1, 0, 64, (0, 0))]),
    ],
    "seam": [
        (1, 1, 1, 0.1, [("step", 0, 0, 200, 2), ("badpilot", 1, 1, 128, (1, 3))]),
        (2, 0, 1, 0.05, [("step", 2, 1, 33, 1), ("wrongpilot", 3, 0, 96, 2)]),
        (0, 0, 1, 0.2, [("step", 1, 0, 250, 3)]),
        (1, 2, 0, 0.1, [("step", 3, 1, 130, 1)]),
    ],
    "last_segment": [
        (1, 0, 1, 0.1, [("step", 0, 0, 230, 1), ("step", 1, 1, 224, 2), ("step", 2, 0, 200, 3)]),
        (1, 2, 1, 0.1, [("step", 3, 1, 129, 1), ("wrongpilot", 0, 0, 128, 1)]),
        (0, 1, 0, 0.2, [("step", 2, 1, 470, 2), ("step", 1, 0, 448, 1)]),
    ],
    "end_check": [
        (1, 0, 1, 0.1, [("step", 0, 0, 240, 1), ("step", 2, 1, 250, 3), ("step", 3, 0, 230, 2),
                        ("step", 1, 1, 100, 1)]),
        (1, 1, 0, 0.05, [("endsum", 0, 0, None, 63), ("endsum", 0, 1, None, 64), ("endsum", 1, 0, None, 447),
                         ("endsum", 1, 1, None, 448), ("endsum", 2, 0, None, 0), ("endsum", 2, 1, None, 511),
                         ("endsum", 3, 0, None, 64), ("endsum", 3, 1, None, 448)]),
        (2, 1, 0, 0.05, [("endsum", 0, 0, None, 55), ("endsum", 0, 1, None, 56), ("endsum", 1, 0, None, 455),
                         ("endsum", 1, 1, None, 456), ("endsum", 2, 0, None, 0), ("endsum", 2, 1, None, 511),
                         ("endsum", 3, 0, None, 56), ("endsum", 3, 1, None, 456)]),
        (0, 2, 0, 0.2, [("step", 3, 1, 500, 1), ("step", 1, 0, 390, 2), ("step", 2, 0, 511, 3)]),
    ],
    "drift": [
        # without a reference the walk judges alone
        (2, 1, 0, 0.05, [("walk", 0, 0, (200, 240), (1, 0)), ("misfit", 1, 0, 2, 5)]),
        (2, 1, 0, 0.05, [("walk", 0, 0, (200, 240), (1, 0)), ("walk", 0, 1, (64, 65), (1, 0)),
                         ("walk", 1, 0, (100, 120), (1, -1)), ("misfit", 1, 0, 1, 0), ("misfit", 1, 1, 4, -1),
                         ("walk", 2, 0, (460, 500), (-1, 0)), ("misfit", 3, 1, 7, 0),
                         ("walk", 3, 0, (10, 20), (1, 200)), ("misfit", 2, 1, 2, 10)]),
        # BPS.NARROW changes the reference, which holds again from the next superframe
        (2, 2, 0, 0.05, [("walk", 0, 1, (50, 60), (1, 0)), ("misfit", 1, 0, 1, 20)], 1),
        (2, 2, 0, 0.05, [("misfit", 1, 0, 1, 0), ("walk", 1, 1, (300, 310), (-1, -1)), ("misfit", 2, 1, 3, 0)], 1),
        (2, 0, 1, 0.05, [("walk", 3, 0, (200, 256), (-1, 0))]),
        (2, 0, 1, 0.05, [("misfit", 1, 1, 7, 0), ("misfit", 0, 0, 2, -1)]),
        (1, 1, 0, 0.05, [("walk", 0, 0, (200, 240), (1, 4)), ("misfit", 0, 0, 3, 0)]),
    ],
    "loose_pilot": [
        (2, 0, 1, 0.05, [("noisypilot", 0, 0, 64, (48, 0)), ("noisypilot", 0, 1, 96, (47, 0)),
                         ("noisypilot", 1, 0, 128, (0, 48)), ("noisypilot", 1, 1, 224, (0, 47)),
                         ("noisypilot", 2, 0, 192, (44, 0)), ("noisypilot", 2, 1, 32, (0, 30)),
                         ("noisypilot", 3, 0, 224, (48, 0)), ("noisypilot", 3, 1, 2, (48, 0))]),
        (2, 1, 0, 0.05, [("noisypilot", 0, 1, 64, (48, 0)), ("noisypilot", 0, 1, 128, (0, 48)),
                         ("noisypilot", 1, 0, 320, (48, 0)),
                         ("noisypilot", 2, 0, 448, (0, 48))]),
        (1, 0, 1, 0.05, [("noisypilot", 0, 0, 64, (47, 0)), ("noisypilot", 1, 1, 96, (0, 47))]),
    ],
}

# the worked examples of the slip chapter, N = 8: (outcomes from the head on, None a failed pilot, turns, erased)
TABLE_ROWS = {
    "any": [
        ([0, 0, 0, 1, 1, 1, 1, 1], [0, 0, 0, 1, 1, 1, 1, 1], [2]),
        ([0, 0, 3, 1, 2, 2, 0, 1], [0, 0, 0, 0, 2, 2, 2, 1], range(1, 8)),
        ([0, 0, 0, 2, 2, 2, 1, 1], [0, 0, 0, 2, 2, 2, 1, 1], range(2, 8)),
        ([0, 0, 0, 0, 0, 0, 3, 3], [0, 0, 0, 0, 0, 0, 3, 3], range(5, 8)),
        ([0, 0, 0, 0, 0, 0, 0, 2], [0, 0, 0, 0, 0, 0, 0, 2], [6, 7]),
        ([1, 1, 1, 1, 1, 1, 1, None], [1, 1, 1, 1, 1, 1, 1, 1], [6, 7]),
    ],
    "qpsk": [
        ([0, 0, 0, 1, 0, 0, 0, 0], [0] * 8, range(2, 8)),
        ([0, 0, None, 0, 0, 0, 0, 0], [0] * 8, range(1, 8)),
    ],
    "qam": [
        ([0, 0, 0, 1, 0, 0, 0, 0], [0] * 8, [2, 3]),
        ([0, 0, None, 0, 0, 0, 0, 0], [0] * 8, [1, 2]),
    ],
}
TABLE_EXPECT = {}


def table_plan(fmt, p_sel, s_half):
    """One superframe with every example of its format on its own lane and polarization."""
    period = P_OF[p_sel]
    rows = TABLE_ROWS["any"] + TABLE_ROWS["qpsk" if fmt == 0 else "qam"]
    events = []
    expect = []
    for index, (outcomes, turns, erased) in enumerate(rows):
        lane, pol = index // POLS, index % POLS
        if outcomes[0] != 0:
            events += [("pilotturn", lane, pol, symbol, outcomes[0]) for symbol in range(4)]
        for pilot, outcome in enumerate(outcomes[1:], start=1):
            if outcome is None:
                events.append(("qpskfail", lane, pol, pilot * period, None) if fmt == 0 else
                              ("badpilot", lane, pol, pilot * period, (1, 3)))
            elif outcome != 0:
                events.append(("pilotturn", lane, pol, pilot * period, outcome))
        expect.append((lane, pol, turns, [int(segment in erased) for segment in range(8)]))
    TABLE_EXPECT[("table", fmt)] = expect
    return (fmt, p_sel, s_half, 0.05, events)


CASES["drift_ratio"] = CASES["drift"]

# Segments 0 and N - 1 at their own bound, one below it and one below the inner bound, and inner segments at the
# edge bound. Each window M needs a superframe that sets the reference first.
EDGE_EVENTS = [("misfit", 0, 0, 0, 0), ("misfitat", 0, 0, 3, ("edge", 0)), ("misfitat", 0, 0, 7, ("inner", -1)),
               ("misfit", 0, 1, 0, -1), ("misfit", 0, 1, 7, -1), ("misfitat", 0, 1, 1, ("edge", 5)),
               ("misfitat", 1, 0, 0, ("inner", -1)), ("misfit", 1, 0, 7, 0), ("misfit", 1, 0, 2, -1),
               ("misfit", 1, 1, 1, 0), ("misfitat", 1, 1, 6, ("edge", 0)), ("misfit", 2, 1, 7, 0),
               ("misfit", 3, 0, 0, -1), ("misfitat", 3, 1, 7, ("inner", -1))]
CASES["drift_edge"] = [
    (2, 1, 0, 0.05, [], 0, 48),
    (2, 1, 0, 0.05, EDGE_EVENTS, 0, 48),
    (2, 0, 0, 0.05, [], 1, 48),
    (2, 0, 0, 0.05, [("misfit", 2, 0, 0, 0), ("misfit", 2, 0, 15, -1), ("misfitat", 2, 0, 8, ("edge", 0)),
                     ("misfitat", 1, 1, 15, ("inner", -1)), ("misfitat", 3, 1, 0, ("inner", -1))], 1, 48),
    (2, 2, 1, 0.05, [], 0, 16),
    (2, 2, 1, 0.05, [("misfit", 0, 0, 0, 0), ("misfit", 0, 1, 1, -1), ("misfitat", 1, 0, 1, ("inner", -1)),
                     ("misfitat", 2, 1, 0, ("edge", -1))], 0, 16),
    # a new window drops the reference, so the same events only walk
    (2, 2, 1, 0.05, [("misfit", 0, 0, 0, 0), ("misfitat", 1, 0, 1, ("inner", -1))], 0, 32),
]
CASES["drift_edge_ratio"] = CASES["drift_edge"]


def reference_plan():
    """Reference lanes with lost signal or equal sums, and segments at their bound and one below it after them."""
    hot = []
    for s in range(8):
        if s == 5:
            hot += [("level", lane, 0, s, 20) for lane in range(LANES)]
        else:
            hot += [("level", s % 4, 0, s, 127), ("level", (s + 1) % 4, 0, s, 0)]
        if s == 2:
            hot.append(("level", 0, 0, s, 0))
        hot.append(("level", 1, 1, s, 120))
        if s < 4:
            hot.append(("level", 3, 1, s, 90))
    # the ratio decides the bound of the third superframe in X and the floor in Y
    high = [("level", lane, 0, s, (50, 56, 127, 44)[lane]) for lane in range(LANES) for s in range(8)]
    return [
        (2, 1, 0, 0.05, hot),
        (2, 1, 0, 0.05, high + [("misfit", 0, 0, 1, 0), ("misfit", 1, 0, 3, -1), ("misfit", 3, 0, 7, 0),
                                ("misfit", 2, 1, 2, 0), ("misfit", 0, 1, 6, -1), ("misfit", 3, 1, 0, 0),
                                ("misfit", 1, 1, 7, -1)]),
        (2, 1, 0, 0.05, [("misfit", 1, 0, 2, 0), ("misfit", 2, 0, 4, -1), ("misfit", 0, 0, 7, -1),
                         ("misfit", 3, 0, 5, 0), ("misfit", 1, 1, 3, 0), ("misfit", 2, 1, 7, -1),
                         ("misfit", 0, 1, 7, 0)]),
    ]


CASES["drift_reference"] = reference_plan()
CASES["table"] = [table_plan(0, 1, 0), table_plan(1, 0, 1), table_plan(2, 1, 0)]


def build_superframe(rng, fmt, p_sel, s_half, noise, events, lfsrs):
    n = S_MAX // 2 if s_half else S_MAX
    period = P_OF[p_sel]
    g = GRID[fmt]
    level = OUTER[fmt]
    margin = PASS_MARGIN[fmt]
    levels = np.arange(-(1 << BITS[fmt]) + 1, (1 << BITS[fmt]), 2)
    positions = pilot_positions(n, period)
    pq = [[[None] * n for _ in range(POLS)] for _ in range(LANES)]
    for lane in range(LANES):
        syms = [rng.choice(levels, n) + 1j * rng.choice(levels, n) for _ in range(POLS)]
        state = lfsrs[lane]
        for j in positions:
            state, bits = lfsr4(state)
            for pol in range(POLS):
                syms[pol][j] = (level if bits[2 * pol] else -level) + 1j * (level if bits[2 * pol + 1] else -level)
        for pol in range(POLS):
            need = np.zeros(n, dtype=int)
            exact = {}
            wrong = {}
            for kind, ev_lane, ev_pol, sym, value in events:
                if ev_lane != lane or ev_pol != pol:
                    continue
                sign_i = np.sign(syms[pol][sym].real)
                sign_q = np.sign(syms[pol][sym].imag)
                ring = level << g
                if kind == "step":
                    need[sym:] = (need[sym:] + value) % 4
                elif kind == "wrongpilot":
                    syms[pol][sym] = syms[pol][sym] * (1j ** value)
                elif kind == "badpilot":
                    syms[pol][sym] = sign_i * value[0] + 1j * sign_q * value[1]
                elif kind == "pilotturn":
                    syms[pol][sym] = syms[pol][sym] * (1j ** (int(need[sym]) - value))
                elif kind == "qpskfail":
                    wrong[sym] = (int(sign_i * (ring - 4)), int(-sign_q))
                elif kind == "noisypilot":
                    exact[sym] = sign_i * (ring - value[0]) + 1j * sign_q * (ring - value[1])
                elif kind == "edgepilot":
                    parts = [ring, ring]
                    parts[value[0]] = margin + value[1]
                    exact[sym] = sign_i * parts[0] + 1j * sign_q * parts[1]
                elif kind == "guardpilot":
                    parts = [ring, ring]
                    parts[value[0]] = GUARD_MARGIN[fmt] + value[1]
                    exact[sym] = sign_i * parts[0] + 1j * sign_q * parts[1]
            silent = np.zeros(n, dtype=bool)
            faint = np.zeros(n, dtype=int)
            for kind, ev_lane, ev_pol, sym, value in events:
                if kind == "silence" and (ev_lane, ev_pol) == (lane, pol):
                    silent[sym:value] = True
                elif kind == "faint" and (ev_lane, ev_pol) == (lane, pol):
                    faint[sym:value[0]] = value[1]
            for j in range(n):
                s = syms[pol][j] * (1 << g)
                s = s + noise * (1 << g) * (rng.normal() + 1j * rng.normal())
                s = exact.get(j, s)
                p, q = turn_pair(s, int(need[j]))
                pq[lane][pol][j] = (quantize(p), quantize(q))
                if j in wrong:
                    pq[lane][pol][j] = (wrong[j], wrong[j])
                if silent[j]:
                    pq[lane][pol][j] = ((0, 0), (0, 0))
                if faint[j]:
                    weak = rng.integers(1, faint[j] + 1, 2) * (2 * rng.integers(0, 2, 2) - 1)
                    pq[lane][pol][j] = ((int(weak[0]), int(weak[1])), (int(-weak[1]), int(weak[0])))
    return n, period, pq


def pack_pq_beat(pq, j):
    word = 0
    shift = 0
    for pol in range(POLS):
        for lane in range(LANES):
            p, q = pq[lane][pol][j]
            for value in (p[0], p[1], q[0], q[1]):
                word |= (value & 0xFFF) << shift
                shift += PQ_W
    return word


PQ_BITS = POLS * LANES * 4 * PQ_W
LFSR_BITS = LANES * 15


ANGLE_W = 9
ANGLE_BITS = POLS * LANES * ANGLE_W


def pack_angles(values):
    """values[pol][lane] in 1/512 turn, as angles_t."""
    word = 0
    for pol in range(POLS):
        for lane in range(LANES):
            word |= (int(values[pol][lane]) % 512) << (ANGLE_W * (pol * LANES + lane))
    return word


FIT_BITS = POLS * LANES * FIT_W


def pack_fits(values):
    """values[pol][lane], as fits_t."""
    word = 0
    for pol in range(POLS):
        for lane in range(LANES):
            word |= int(values[pol][lane]) << (FIT_W * (pol * LANES + lane))
    return word


def pack_in(valid, first, last, j, buf, fmt, p_sel, s_half, seed, lfsrs, pq_word, angle_word=0, end_word=0,
            fit_word=0, narrow=0, m=0):
    word = fit_word | end_word << FIT_BITS | angle_word << (FIT_BITS + ANGLE_BITS) | \
        pq_word << (FIT_BITS + 2 * ANGLE_BITS)
    shift = PQ_BITS + 2 * ANGLE_BITS + FIT_BITS
    lfsr_word = 0
    for lane in range(LANES):
        lfsr_word |= (lfsrs[lane] & 0x7FFF) << (15 * lane)
    for value, width in ((lfsr_word, LFSR_BITS), (seed, 15), (m, 6), (narrow, 1), (s_half, 1), (p_sel, 2), (fmt, 2),
                         (buf, 1), (j, 9), (last, 1), (first, 1), (valid, 1)):
        word |= (int(value) & ((1 << width) - 1)) << shift
        shift += width
    return word


IN_BITS = FIT_BITS + 2 * ANGLE_BITS + PQ_BITS + LFSR_BITS + 15 + 6 + 1 + 1 + 2 + 2 + 1 + 9 + 3
LOCK_BITS = POLS * LANES * 2
# the PLL writes the lock flag of a segment this many cycles before its closing pilot enters lds_slip, and the flag of
# the last segment this many cycles before the end write
LOCK_LEAD = 34
LOCK_RATE = 0.15
LOCK_ALL_RATE = 0.3
CUT_W = SEG_W + 1
SIDE_BITS = 16 + 1 + SEG_W + POLS * LANES * 2 + POLS * LANES + POLS * LANES * CUT_W + POLS * LANES


def pack_side(cycle, last, seg, turns, erases, cuts, foreign):
    word = 0
    for pol in range(POLS):
        for lane in range(LANES):
            word |= int(foreign[pol][lane]) << (pol * LANES + lane)
    shift = POLS * LANES
    for pol in range(POLS):
        for lane in range(LANES):
            word |= (cuts[pol][lane] & ((1 << CUT_W) - 1)) << (shift + CUT_W * (pol * LANES + lane))
    shift += POLS * LANES * CUT_W
    for pol in range(POLS):
        for lane in range(LANES):
            word |= (erases[pol][lane] & 1) << (shift + pol * LANES + lane)
    shift += POLS * LANES
    for pol in range(POLS):
        for lane in range(LANES):
            word |= (turns[pol][lane] & 3) << (shift + 2 * (pol * LANES + lane))
    shift += 2 * POLS * LANES
    word |= (seg & ((1 << SEG_W) - 1)) << shift
    shift += SEG_W
    word |= int(last) << shift
    shift += 1
    word |= (cycle & 0xFFFF) << shift
    return word


END_BITS = 16 + 2 * POLS * LANES + POLS * ANGLE_W


def pack_end(cycle, fails, drifts, phases):
    word = 0
    for pol in range(POLS):
        word |= (phases[pol] % 512) << (ANGLE_W * pol)
    shift = POLS * ANGLE_W
    for flags in (drifts, fails):
        for pol in range(POLS):
            for lane in range(LANES):
                word |= int(flags[pol][lane]) << (shift + pol * LANES + lane)
        shift += POLS * LANES
    return word | (cycle & 0xFFFF) << shift


def end_plan(rng, events, per_lane, n, segs):
    """End sum e per lane and polarization, and D and B of the last symbol that give it with the applied turn."""
    sums = [[0] * LANES for _ in range(POLS)]
    ends = [[0] * LANES for _ in range(POLS)]
    angles = [[0] * LANES for _ in range(POLS)]
    for lane in range(LANES):
        for pol in range(POLS):
            applied = per_lane[lane][segs - 1][pol][0]
            need = sum(e[4] for e in events if e[0] == "step" and e[1:3] == (lane, pol) and e[3] <= n - 1) % 4
            fixed = [e[4] for e in events if e[0] == "endsum" and e[1:3] == (lane, pol)]
            e = fixed[0] if fixed else (128 * (applied - need) + int(rng.integers(-40, 41))) % 512
            sums[pol][lane] = e
            ends[pol][lane] = int(rng.integers(0, 512))
            angles[pol][lane] = (e - ends[pol][lane] - 128 * applied) % 512
    return sums, ends, angles


def end_fails(e, fmt):
    low, high = END_BOUNDS[fmt]
    return low <= e < high


def build_case(name, plan, outdir):
    rng = np.random.default_rng(sum(map(ord, name)) * 104729)
    # the end check draws from its own generator, so the other stimulus stays as it was
    end_rng = np.random.default_rng(sum(map(ord, name)) * 7927)
    lock_rng = np.random.default_rng(sum(map(ord, name)) * 15485863)
    drift_rng = np.random.default_rng(sum(map(ord, name)) * 31337)
    reference = None
    lock_writes = []
    # qpsk foreign flags kept and held down by a lock flag
    foreign_seen = {False: 0, True: 0}
    in_lines = []
    side_lines = []
    end_lines = []
    totals = [[0, 0, 0] for _ in range(POLS)]
    buf = 0
    seed = 0x1234
    for fmt, p_sel, s_half, noise, events, *options in plan:
        narrow = options[0] if options else 0
        m = options[1] if len(options) > 1 else 0
        for _ in range(0 if name == "seam" else int(rng.integers(0, 6))):
            in_lines.append(pack_in(0, 0, 0, 0, 0, 0, 0, 0, 0, [0] * LANES, 0))
        lfsrs = [int(rng.integers(1, 1 << 15)) for _ in range(LANES)]
        pilot_events = [e for e in events if e[0] not in ("walk", "misfit", "misfitat", "level")]
        n, period, pq = build_superframe(rng, fmt, p_sel, s_half, noise, pilot_events, lfsrs)
        # the misfit reference holds for the next superframe with the same format, framing and BPS settings
        key = (fmt, p_sel, s_half, narrow, m)
        bounds = [None] * POLS
        if reference is not None and reference[0] == key:
            bounds = [misfit_bound(reference[1][pol], P_OF[p_sel], n, m) for pol in range(POLS)]
        traces = [[drift_traces(drift_rng, events, lane, pol, fmt, P_OF[p_sel], n, narrow, bounds[pol],
                                QUIET.get(name, (3, 6)))
                   for pol in range(POLS)] for lane in range(LANES)]
        drift = [[drift_flags(*traces[lane][pol], fmt, P_OF[p_sel], n, narrow, bounds[pol]) for pol in range(POLS)]
                 for lane in range(LANES)]
        reference = (key, fit_reference([[traces[lane][pol][1] for pol in range(POLS)] for lane in range(LANES)],
                                        P_OF[p_sel], n))
        start = len(in_lines)
        seed = (seed * 3 + 1) & 0x7FFF
        for j in range(n):
            in_lines.append(None)
        buf ^= 1
        per_lane = []
        cuts = []
        foreign = []
        checks = []
        frame_totals = [[0, 0, 0] for _ in range(POLS)]
        for lane in range(LANES):
            writes, lane_cuts, events_out, lane_checks, lane_foreign = slip_model(
                [[pq[lane][pol][j] for j in range(n)] for pol in range(POLS)], lfsrs[lane], fmt, period, n,
                drift[lane])
            per_lane.append(writes)
            cuts.append(lane_cuts)
            foreign.append(lane_foreign)
            checks.append(lane_checks)
            for pol in range(POLS):
                for index in range(3):
                    frame_totals[pol][index] += events_out[pol][index]
                    totals[pol][index] += events_out[pol][index]
        segs = n // period

        # D is noise except in the cycle of the last symbol, where lds_slip reads it, and so is B outside 64-QAM
        sums, ends, angles = end_plan(end_rng, events, per_lane, n, segs)
        for j in range(n):
            if j == n - 1:
                angle_word, end_word = pack_angles(angles), pack_angles(ends)
            else:
                angle_word = pack_angles(end_rng.integers(0, 512, (POLS, LANES)))
                end_word = pack_angles(end_rng.integers(0, 512, (POLS, LANES)))
            if fmt == 2:
                angle_word = pack_angles([[angles[pol][lane] + traces[lane][pol][0][j] for lane in range(LANES)]
                                          for pol in range(POLS)])
            fit_word = pack_fits([[traces[lane][pol][1][j] for lane in range(LANES)] for pol in range(POLS)])
            in_lines[start + j] = pack_in(1, j == 0, j == n - 1, j, buf ^ 1, fmt, p_sel, s_half, seed, lfsrs,
                                          pack_pq_beat(pq, j), angle_word, end_word, fit_word, narrow, m)
        # lock flags of the PLL lanes, each written into the flag of its segment parity
        lock = lock_rng.random((segs, POLS, LANES)) < LOCK_RATE
        # lanes that do not track, flagged in every segment before the last
        if fmt == 0:
            lock[:segs - 1] |= lock_rng.random((POLS, LANES)) < LOCK_ALL_RATE
        for s_index in range(segs):
            closing = start + (s_index + 1) * period if s_index < segs - 1 else start + n
            lock_writes.append((max(0, closing - LOCK_LEAD), s_index % 2, lock[s_index]))
        fails = [[lane < LANES - 1 and end_fails(sums[pol][lane], fmt) for lane in range(LANES)] for pol in range(POLS)]
        checked_fails = [row[:] for row in fails]
        for pol in range(POLS):
            for lane in range(LANES):
                fails[pol][lane] = fails[pol][lane] or bool(lock[segs - 1, pol, lane])
        # the drift of the last segment of every lane is written and counted beside the fail bits
        drifts = [[drift[lane][pol][segs - 1] for lane in range(LANES)] for pol in range(POLS)]
        end_lines.append(pack_end(start + n, fails, drifts, [sums[pol][LANES - 1] for pol in range(POLS)]))
        for pol in range(POLS):
            frame_totals[pol][2] += sum(drifts[pol])
            totals[pol][2] += sum(drifts[pol])
        # the fail bit of the last lane goes to lds_xpose_out uncounted
        for pol in range(POLS):
            frame_totals[pol][2] += sum(fails[pol][:LANES - 1])
            totals[pol][2] += sum(fails[pol][:LANES - 1])
        for e in events:
            if e[0] == "step" and e[3] > (segs - 1) * period and e[1] < LANES - 1:
                assert checked_fails[e[2]][e[1]], (name, "slip after the last pilot not flagged", e)
            if e[0] == "endsum":
                assert checked_fails[e[2]][e[1]] == (e[1] < LANES - 1 and end_fails(e[4], fmt)), (name, e)
        for s in range(segs):
            if s < segs - 1:
                cycle = start + (s + 1) * period + WRITE_DELAY
            else:
                cycle = start + (segs - 1) * period + WRITE_DELAY + 1
            turns = [[per_lane[lane][s][pol][0] for lane in range(LANES)] for pol in range(POLS)]
            erases = [[int(per_lane[lane][s][pol][1]) for lane in range(LANES)] for pol in range(POLS)]
            if s < segs - 1:
                for pol in range(POLS):
                    for lane in range(LANES):
                        if lock[s, pol, lane] and not erases[pol][lane]:
                            erases[pol][lane] = 1
                            frame_totals[pol][2] += 1
                            totals[pol][2] += 1
            cut = [[cuts[lane][pol] if s == segs - 1 else 0 for lane in range(LANES)] for pol in range(POLS)]
            # a qpsk lane with a lock flag in every segment before the last raises no foreign flag
            flags = [[foreign[lane][pol] and s == segs - 1 and not (fmt == 0 and lock[:segs - 1, pol, lane].all())
                      for lane in range(LANES)] for pol in range(POLS)]
            if s == segs - 1 and fmt == 0:
                for pol in range(POLS):
                    for lane in range(LANES):
                        if foreign[lane][pol]:
                            foreign_seen[flags[pol][lane]] += 1
            side_lines.append(pack_side(cycle, s == segs - 1, s, turns, erases, cut, flags))
        scenario_checks(name, fmt, events, per_lane, cuts, checks, period, segs)
        # a qpsk pilot with a signal fails only when an event puts it on or beyond an axis
        if fmt == 0:
            placed = {(event[1], event[2], event[3]) for event in events if event[0] in ("qpskfail", "edgepilot")}
            silent = [event[1:] for event in events if event[0] == "silence"]
            silent += [(*event[1:4], event[4][0]) for event in events if event[0] == "faint"]
            for lane in range(LANES):
                for (pol, sym), check in checks[lane].items():
                    quiet = any((lane, pol) == (ev_lane, ev_pol) and first <= sym < (n if last is None else last)
                                for ev_lane, ev_pol, first, last in silent)
                    assert check[1] or quiet or (lane, pol, sym) in placed, (name, "qpsk fail", lane, pol, sym)
        if name == "qpsk_pass":
            on_axis = [sum(1 for event in events if event[0] == "edgepilot" and event[2] == pol and event[3] >= 4
                           and event[4][1] < 0) for pol in range(POLS)]
            assert [frame_totals[pol][1] for pol in range(POLS)] == on_axis, (name, "failed pilots", frame_totals)
    for _ in range(12):
        in_lines.append(pack_in(0, 0, 0, 0, 0, 0, 0, 0, 0, [0] * LANES, 0))
    held = np.zeros((POLS, LANES, 2), dtype=bool)
    writes = sorted(lock_writes, key=lambda item: item[0])
    for index in range(len(in_lines)):
        while writes and writes[0][0] <= index:
            _, parity, flags = writes.pop(0)
            held[:, :, parity] = flags
        word = 0
        for pol in range(POLS):
            for lane in range(LANES):
                for parity in range(2):
                    word |= int(held[pol, lane, parity]) << (2 * (pol * LANES + lane) + parity)
        in_lines[index] |= word << IN_BITS
    digits_in = (IN_BITS + LOCK_BITS + 3) // 4
    digits_side = (SIDE_BITS + 3) // 4
    with open(os.path.join(outdir, name + "_in.hex"), "w") as f:
        f.writelines("%0*x\n" % (digits_in, w) for w in in_lines)
    with open(os.path.join(outdir, name + "_side.hex"), "w") as f:
        f.writelines("%0*x\n" % (digits_side, w) for w in side_lines)
    with open(os.path.join(outdir, name + "_end.hex"), "w") as f:
        f.writelines("%0*x\n" % ((END_BITS + 3) // 4, w) for w in end_lines)
    with open(os.path.join(outdir, name + "_len.txt"), "w") as f:
        f.write("%d %d %d\n" % (len(in_lines), len(side_lines), len(end_lines)))
        for pol in range(POLS):
            f.write("%d %d %d\n" % tuple(totals[pol]))
    return foreign_seen


def scenario_checks(name, fmt, events, per_lane, cuts, checks, period, segs):
    """Make sure each scenario shows the behaviour it is named after."""
    edge_seen = set()
    for lane, pol, turns, erased in TABLE_EXPECT.get((name, fmt), []):
        applied = [per_lane[lane][s][pol][0] for s in range(segs)]
        erase = [int(per_lane[lane][s][pol][1] or s >= cuts[lane][pol]) for s in range(segs)]
        assert (applied, erase) == (turns, erased), (name, fmt, lane, pol, applied, erase)
    for kind, lane, pol, sym, value in events:
        turn = value
        need = sum(e[4] for e in events if e[0] == "step" and e[1:3] == (lane, pol) and e[3] <= sym) % 4
        chosen, ok, cand, target = checks[lane][(pol, sym)] if (pol, sym) in checks[lane] else (None,) * 4
        applied = [per_lane[lane][s][pol][0] for s in range(segs)]
        erased = [per_lane[lane][s][pol][1] for s in range(segs)]
        if kind == "step":
            first_fixed = -(-sym // period)
            if sym % period == 0:
                first_fixed = sym // period
            for s in range(first_fixed, segs):
                assert applied[s] == turn, (name, lane, pol, s, applied)
            assert sym <= first_fixed * period <= sym + period
            if first_fixed == segs - 1:
                assert erased[segs - 1], (name, "last segment turned without erasure")
        elif kind == "pilotturn":
            assert chosen == value and ok, (name, "pilot turn", lane, pol, sym, chosen)
        elif kind == "qpskfail":
            assert not ok, (name, "qpsk pilot passed", lane, pol, sym, cand)
        elif kind == "wrongpilot":
            assert all(t == 0 or e for t, e in zip(applied, erased)), (name, "a wrong pilot turned a segment")
        elif kind == "badpilot":
            assert not ok, (name, "inner point passed", lane, pol, sym, cand)
            seg = sym // period
            if sym < 4:
                bad_head = sum(1 for e in events if e[0] == "badpilot" and e[1:3] == (lane, pol) and e[3] < 4)
                assert erased[0] == (bad_head >= 2), (name, "head vote", bad_head, erased[0])
            else:
                assert erased[seg - 1] and erased[seg], (name, "failed pilot did not erase", erased)
        elif kind == "noisypilot":
            assert chosen == need and ok and not slicer_match(cand, target, fmt), (name, "noisy pilot", sym, cand)
            seg = sym // period
            if sym >= 4 and loose(cand, fmt):
                assert erased[seg] and erased[seg - 1], (name, "loose pilot not erased", erased)
            else:
                assert not erased[seg] and (sym < 4 or not erased[seg - 1]), (name, "noisy pilot erased", erased)
        elif kind == "guardpilot":
            # the first pilot after a step opens the first segment with the new turn
            seg = sym // period
            assert chosen == need and ok and applied[seg] == need != applied[seg - 1], (name, "guard pilot", sym)
            assert erased[seg] == (value[1] < 0), (name, "guard pilot erasure", lane, pol, sym, erased)
        elif kind == "edgepilot":
            edge_seen.add((value[1] >= 0, target[value[0]] > 0))
            assert chosen == need and ok == (value[1] >= 0), (name, "edge pilot", sym, cand, target)
        elif kind in ("silence", "faint"):
            last = value[0] if kind == "faint" else value
            last = segs * period if last is None else last
            for pilot in [j for j in range(sym, last) if j < 4 or j % period == 0]:
                assert not checks[lane][(pol, pilot)][1], (name, "silent pilot passed", lane, pol, pilot)
                for seg in {max(pilot // period - 1, 0), pilot // period}:
                    assert erased[seg] or seg >= cuts[lane][pol], (name, "silent segment kept", lane, pol, seg)
    if any(e[0] == "edgepilot" for e in events):
        wanted = {(True, True), (True, False), (False, True), (False, False)}
        assert wanted <= edge_seen, (name, "edge pilots miss a side", edge_seen)


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    seen = {False: 0, True: 0}
    for name, plan in CASES.items():
        for kept, count in build_case(name, plan, outdir).items():
            seen[kept] += count
    # the qpsk foreign flag must be seen both kept and held down by a lock flag
    assert seen[False] and seen[True], ("qpsk foreign flags", seen)


if __name__ == "__main__":
    main()

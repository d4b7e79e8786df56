import numpy as np

from .bps import quarter_turn
from .fixed import pilot_positions


def turn_changes(turn):
    """Segments after which the turn changes. turn: (..., segments); returns (..., segments)."""
    change = np.zeros(turn.shape, dtype=bool)
    change[..., :-1] = turn[..., :-1] != turn[..., 1:]
    return change


def turn_guard(turn):
    """Segments before the erased segment after which the turn changes, erased whole because their closing pilot
    may have read the old turn by noise after a slip. turn: (..., segments); returns (..., segments)."""
    guard = np.zeros(turn.shape, dtype=bool)
    guard[..., :-1] = turn_changes(turn)[..., 1:]
    return guard


def turn_edges(turn, erase, s, p_len):
    """Slots the skew FIR reaches from a change of turn: the first three slots of the segment with the new turn,
    of the segment after it as well when that one is erased, and the two data slots before the opening pilot of
    the guard segment. turn, erase: (..., segments); returns (..., s)."""
    edge = np.zeros(turn.shape[:-1] + (s,), dtype=bool)
    change = turn_changes(turn)
    segments = turn.shape[-1]
    for segment in range(segments - 1):
        flag = change[..., segment][..., None]
        after = (segment + 1) * p_len
        edge[..., after:after + 3] |= flag
        if segment + 2 < segments:
            later = flag & erase[..., segment + 1][..., None]
            edge[..., after + p_len:after + p_len + 3] |= later
        if segment >= 2:
            before = (segment - 1) * p_len
            edge[..., before - 2:before] |= flag
    return edge


CONFIRM_MIN_SEGMENTS = 8
# heads of the next superframe that make the tail status
TAIL_HEADS = 3


def miss_limit(lanes):
    """Unconfirmed head misses that erase their whole superframe."""
    return max(2, lanes // 8)


def unconfirmed(sb_miss, erase, s, p_len):
    """Missed heads (LANES,) that the pilots of their lane do not forgive. A miss is forgiven when every pilot of
    its own lane passes with one turn in both polarizations, which lds_slip shows by erasing no segment of that
    lane."""
    confirmed = ~np.asarray(erase, dtype=bool).any(axis=(0, 2)) & (s // p_len >= CONFIRM_MIN_SEGMENTS)
    return np.asarray(sb_miss, dtype=bool) & ~confirmed


def head_erase(sb_miss, next_miss, erase, s, p_len):
    """Sub-blocks (LANES,) erased by the head checks. A superframe with miss_limit or more unforgiven misses is
    erased whole, because its pilots may carry a foreign seed."""
    miss = unconfirmed(sb_miss, erase, s, p_len)
    if miss.sum() >= miss_limit(miss.size):
        return np.ones(miss.shape, dtype=bool)
    return miss | np.concatenate([miss[1:], [bool(next_miss)]])


def turns_before_unclean(turn, erase):
    """Segments (POLS, LANES, segments) after the first change of turn of a lane whose next lane is not clean, that is
    has a segment that lds_slip erased in either polarization. The last lane has no clean next lane. A symbol shift
    can make the later pilots of its lane pass with one new turn, which mimics a slip, and leaves every later lane
    shifted, where a clean lane is as unlikely as a confirmed missed head."""
    turn = np.asarray(turn)
    clean = ~np.asarray(erase, dtype=bool).any(axis=(0, 2))
    unclean_next = np.concatenate([~clean[1:], [True]])
    after = np.zeros(turn.shape, dtype=bool)
    after[..., 1:] = np.logical_or.accumulate(turn_changes(turn)[..., :-1], axis=-1)
    return after & unclean_next[None, :, None]


def shifted_lanes(foreign, last_end=None):
    """Lanes (LANES,) erased whole, in both polarizations, because a symbol shift may have moved their symbols: a lane
    one of whose next two lanes shows foreign pilots in either polarization, and the last lane when it shows foreign
    pilots itself or the phase part of its end check, completed at the pop, failed in either polarization
    (last_end, (POLS,)). A shift moves every later sub-block, so the later lanes read data under all of their
    pilots."""
    foreign = np.asarray(foreign, dtype=bool).any(axis=0)
    whole = np.zeros(foreign.shape, dtype=bool)
    whole[:-1] = foreign[1:]
    whole[:-2] |= foreign[2:]
    whole[-1] = foreign[-1] or (last_end is not None and bool(np.any(last_end)))
    return whole


def end_slots(end_fail, s, p_len, previous_end=None):
    """Slots erased by a failed end check of (POLS, LANES): the last two segments, the two data slots before the
    opening pilot of segment N - 2 and the head pilots 0 to 2 of the next sub-block. Segment N - 2 is a guard segment,
    because the last pilot may have read the old turn by noise after a slip in it. The next sub-block of the last lane
    is sub-block 0 of the next superframe read out, so previous_end (POLS,) holds the failed end checks of the last
    lane of the superframe read out before, when its tail status was not a miss."""
    end_fail = np.asarray(end_fail, dtype=bool)
    slots = np.zeros(end_fail.shape + (s,), dtype=bool)
    slots[..., max(s - 2 * p_len - 2, 0):] = end_fail[..., None]
    slots[..., 1:, :3] |= end_fail[..., :-1, None]
    if previous_end is not None:
        slots[..., 0, :3] |= np.asarray(previous_end, dtype=bool)[..., None]
    return slots


def readout(p, q, turn, erase, sb_miss, next_miss, s, p_len, end_fail=None, foreign=None, last_end=None,
            last_drift=None, previous_end=None):
    """Lane results of one superframe to natural order: values (POLS, LANES*S, 2), pilot (LANES*S,), erase (POLS, LANES*S).

    next_miss is the tail status of the last sub-block: one of the next superframe's first TAIL_HEADS heads missed or
    did not come. foreign: lanes (POLS, LANES) whose pilots show a symbol shift, from lds_slip. last_end: the phase
    part of the completed end check of the last lane (POLS,). last_drift: lanes (POLS, LANES) whose last segment
    drifted, which erases that segment alone. previous_end: the failed end checks of the last lane (POLS,) of the
    superframe read out before, after a tail status that was not a miss."""
    lanes = p.shape[1]
    segment = np.arange(s) // p_len
    slot_turn = turn[:, :, segment]
    value, _ = quarter_turn(p, q, slot_turn)

    head = head_erase(sb_miss, next_miss, erase, s, p_len)
    segment_erase = erase | turn_guard(turn) | turns_before_unclean(turn, erase)
    slot_erase = segment_erase[:, :, segment] | head[None, :, None] | turn_edges(turn, erase, s, p_len)
    if end_fail is not None:
        slot_erase |= end_slots(end_fail, s, p_len, previous_end)
    if last_drift is not None:
        slot_erase[..., s - p_len:] |= np.asarray(last_drift, dtype=bool)[..., None]
    if foreign is not None:
        slot_erase |= shifted_lanes(foreign, last_end)[None, :, None]

    pilot = np.tile(pilot_positions(s, p_len), lanes)
    return value.reshape(2, lanes * s, 2), pilot, slot_erase.reshape(2, lanes * s)

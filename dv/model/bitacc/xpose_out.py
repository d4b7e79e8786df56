import numpy as np

from .bps import quarter_turn
from .fixed import pilot_positions


def turn_changes(turn):
    """Segments after which the turn changes. turn: (..., segments); returns (..., segments)."""
    change = np.zeros(turn.shape, dtype=bool)
    change[..., :-1] = turn[..., :-1] != turn[..., 1:]
    return change


def turn_guard(turn):
    """Segments on either side of a segment after which the turn changes, erased whole because one pilot turned by
    noise can put the change a segment early or late."""
    change = turn_changes(turn)
    guard = np.zeros(turn.shape, dtype=bool)
    guard[..., 1:] |= change[..., :-1]
    guard[..., :-1] |= change[..., 1:]
    return guard


def turn_edges(turn, s, p_len):
    """Slots the skew FIR reaches from the guard segments of a turn change: the opening pilot and the two data slots
    after it of the segment after the later guard, and the two data slots before the opening pilot of the earlier
    guard. turn: (..., segments); returns (..., s)."""
    edge = np.zeros(turn.shape[:-1] + (s,), dtype=bool)
    change = turn_changes(turn)
    for segment in range(turn.shape[-1]):
        flag = change[..., segment][..., None]
        after = (segment + 2) * p_len
        if after < s:
            edge[..., after:after + 3] |= flag
        before = (segment - 1) * p_len
        if before > 0:
            edge[..., before - 2:before] |= flag
    return edge


CONFIRM_MIN_SEGMENTS = 8


def head_erase(sb_miss, next_miss, erase, s, p_len):
    """Sub-blocks (LANES,) erased by the head checks. A missed head is forgiven when every pilot of its own lane
    passes with one turn in both polarizations, which lds_slip shows by erasing no segment of that lane."""
    miss = np.asarray(sb_miss, dtype=bool)
    confirmed = ~np.asarray(erase, dtype=bool).any(axis=(0, 2)) & (s // p_len >= CONFIRM_MIN_SEGMENTS)
    miss = miss & ~confirmed
    return miss | np.concatenate([miss[1:], [bool(next_miss)]])


def end_slots(end_fail, s, p_len):
    """Slots erased by a failed end check of (POLS, LANES): the last segment, the two data slots before its opening
    pilot and the head pilots 0 to 2 of the next sub-block of the same superframe."""
    end_fail = np.asarray(end_fail, dtype=bool)
    slots = np.zeros(end_fail.shape + (s,), dtype=bool)
    slots[..., s - p_len - 2:] = end_fail[..., None]
    slots[..., 1:, :3] |= end_fail[..., :-1, None]
    return slots


def readout(p, q, turn, erase, sb_miss, next_miss, s, p_len, end_fail=None):
    """Lane results of one superframe to natural order: values (POLS, LANES*S, 2), pilot (LANES*S,), erase (POLS, LANES*S).

    next_miss is the tail status of the last sub-block: the next superframe's first head missed or did not come."""
    lanes = p.shape[1]
    segment = np.arange(s) // p_len
    slot_turn = turn[:, :, segment]
    value, _ = quarter_turn(p, q, slot_turn)

    head = head_erase(sb_miss, next_miss, erase, s, p_len)
    slot_erase = (erase | turn_guard(turn))[:, :, segment] | head[None, :, None] | turn_edges(turn, s, p_len)
    if end_fail is not None:
        slot_erase |= end_slots(end_fail, s, p_len)

    pilot = np.tile(pilot_positions(s, p_len), lanes)
    return value.reshape(2, lanes * s, 2), pilot, slot_erase.reshape(2, lanes * s)

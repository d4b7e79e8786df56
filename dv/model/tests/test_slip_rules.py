import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import float_model  # noqa: E402
from bitacc import fixed, slip  # noqa: E402

F = None


def outcome_arrays(pattern):
    turn = np.array([0 if value is F else value for value in pattern], dtype=np.int64)
    passed = np.array([value is not F for value in pattern])
    return turn, passed


def bitacc_rules(pattern, qam):
    turn, passed = outcome_arrays(pattern)
    applied, erase = slip.segment_turns(turn[None], passed[None])
    cut = slip.tail_cut(turn[None], passed[None], qam)
    erase |= np.arange(turn.size) >= cut[..., None]
    return applied[0].tolist(), erase[0].tolist()


def rules(pattern, qam):
    turns, erase = bitacc_rules(pattern, qam)
    outcomes = [(0, False) if value is F else (value, True) for value in pattern]
    float_turns, float_erase = float_model.slip_decisions(outcomes, qam)
    assert (turns, erase) == (list(float_turns), list(float_erase))
    return turns, [int(value) for value in erase]


# pilot outcomes list the head first, then every in-body pilot; F is a failed pilot
CASES = [
    # name, outcomes, qam, turns, erase
    ("clean", [0, 0, 0, 0, 0, 0, 0, 0], None, [0] * 8, [0] * 8),
    ("clean turned head", [2, 2, 2, 2], None, [2] * 4, [0] * 4),
    ("slip", [0, 0, 0, 1, 1, 1, 1, 1], None, [0, 0, 0, 1, 1, 1, 1, 1], [0, 0, 1, 0, 0, 0, 0, 0]),
    ("slip before last two pilots", [0, 0, 0, 0, 0, 3, 3, 3], None, [0] * 5 + [3, 3, 3], [0] * 4 + [1, 0, 0, 0]),
    ("slip confirmed by one pilot only", [0, 0, 0, 0, 0, 0, 3, 3], None, [0] * 6 + [3, 3], [0] * 5 + [1, 1, 1]),
    ("slip in the last body segment", [0, 0, 0, 1], None, [0, 0, 0, 1], [0, 0, 1, 1]),
    ("lone pilot qpsk", [0, 0, 0, 1, 0, 0, 0, 0], False, [0] * 8, [0, 0, 1, 1, 1, 1, 1, 1]),
    ("lone pilot qam", [0, 0, 0, 1, 0, 0, 0, 0], True, [0] * 8, [0, 0, 1, 1, 0, 0, 0, 0]),
    ("failed pilot qpsk", [0, 0, F, 0, 0, 0], False, [0] * 6, [0, 1, 1, 1, 1, 1]),
    ("failed pilot qam", [0, 0, F, 0, 0, 0], True, [0] * 6, [0, 1, 1, 0, 0, 0]),
    ("lone last pilot", [0, 0, 0, 2], None, [0, 0, 0, 2], [0, 0, 1, 1]),
    ("failed last pilot", [0, 0, 0, F], None, [0, 0, 0, 0], [0, 0, 1, 1]),
    ("failed head", [F, 1, 1, 1], None, [0, 1, 1, 1], [1, 0, 0, 0]),
    ("failed head and jump", [F, 1, 1, 2], None, [0, 1, 1, 2], [1, 1, 1, 1]),
    ("shift, random turns", [0, 0, 3, 1, 2, 2, 0, 1], None, [0, 0, 0, 0, 2, 2, 2, 1], [0, 1, 1, 1, 1, 1, 1, 1]),
    ("shift, pseudo slip then jump", [0, 0, 0, 2, 2, 2, 1, 1], None, [0, 0, 0, 2, 2, 2, 1, 1],
     [0, 0, 1, 1, 1, 1, 1, 1]),
    ("shift in qam, pilots fail", [0, 0, F, F, 1, F, F, F], True, [0] * 8, [0, 1, 1, 1, 1, 1, 1, 1]),
    ("two lone pilots qam", [0, 1, 0, 0, 3, 0, 0], True, [0] * 7, [1, 1, 0, 1, 1, 0, 0]),
    ("lone pilot after slip qam", [0, 0, 1, 1, 3, 1, 1], True, [0, 0, 1, 1, 1, 1, 1], [0, 1, 1, 1, 1, 1, 1]),
    ("two segments", [0, 1], None, [0, 1], [1, 1]),
    ("two segments clean", [1, 1], None, [1, 1], [0, 0]),
    ("failed last pilot keeps the turn", [1, 1, 1, 1, 1, 1, 1, F], None, [1] * 8, [0] * 6 + [1, 1]),
    ("failed last pilot after a slip", [0, 0, 2, 2, F], None, [0, 0, 2, 2, 2], [0, 1, 1, 1, 1]),
]


@pytest.mark.parametrize("name, pattern, qam, turns, erase", CASES, ids=[case[0] for case in CASES])
def test_pattern(name, pattern, qam, turns, erase):
    for mode in ((False, True) if qam is None else (qam,)):
        assert rules(pattern, mode) == (turns, erase), (name, mode)


def test_random_patterns_agree_and_never_apply_an_unconfirmed_turn():
    rng = np.random.default_rng(5)
    for _ in range(3000):
        count = int(rng.choice([2, 4, 8, 16]))
        pattern = [F if rng.random() < 0.15 else int(rng.integers(0, 4)) if rng.random() < 0.4 else 0
                   for _ in range(count)]
        for qam in (False, True):
            turns, erase = rules(pattern, qam)
            # an unerased segment carries the turn that its own pilots and every later pilot show
            for segment in range(count):
                if erase[segment]:
                    continue
                assert pattern[segment] is not F and turns[segment] == pattern[segment]
                if segment < count - 1:
                    assert pattern[segment + 1] == pattern[segment]
                # a turn other than the head's needs two later pilots showing it
                if turns[segment] != pattern[0] or pattern[0] is F:
                    assert segment <= count - 3 or all(value == turns[segment] for value in pattern[-3:])


def test_bitacc_run_erases_slip_segment_and_keeps_the_rest():
    lanes, s, period = 2, 512, 64
    seeds = np.array([0x7FFF, 0x1234])
    for fmt, g, outer in ((0, 6, 1), (1, 5, 3)):
        cfg = fixed.Config(fmt=fmt, p_sel=1)
        positions, reference = slip.pilot_reference(seeds, s, period, fmt, g, outer)
        values = np.zeros((2, lanes, s, 2), dtype=np.int64)
        values[:, :, positions] = reference
        # a quarter turn from symbol 300 of lane 0 in Y, inside segment 4
        values[1, 0, 300:] = np.stack([values[1, 0, 300:, 1], -values[1, 0, 300:, 0]], axis=-1)
        q = np.stack([-values[..., 1], values[..., 0]], axis=-1)
        turn, erase = slip.run(values, q, seeds, cfg, s)
        assert turn[1, 0].tolist() == [0, 0, 0, 0, 0, 1, 1, 1]
        assert erase[1, 0].tolist() == [False] * 4 + [True] + [False] * 3
        assert not turn[0].any() and not erase[0].any() and not erase[1, 1].any()


def test_last_pilot_turned():
    assert rules([0, 0, 0, 0, 0, 0, 0, 2], False) == ([0] * 7 + [2], [0] * 6 + [1, 1])
    assert rules([0, 0, 0, 0, 0, 0, 0, 2], True) == ([0] * 7 + [2], [0] * 6 + [1, 1])


def tail_records(next_valid, next_sof, miss_head, gap, cut=None, second_sof=None):
    """Tail status after an eof beat followed by the first three sub-blocks of the next superframe, with a miss at
    head miss_head (None for none), gap cycles from the sof on, a beat that is not valid or a sof at a later beat."""
    from bitacc import top
    s, lanes = 256, 8
    block = s // lanes
    records = [dict(u=10, lane=1, valid=True, sof=False, eof=True, sb_first=False, sb_miss=False)]
    for beat in range(2 * block + 1):
        head = beat % block == 0
        records.append(dict(u=11 + beat, lane=1, valid=next_valid or beat > 0, sof=next_sof and beat == 0, eof=False,
                            sb_first=head, sb_miss=head and beat // block == miss_head))
    if cut is not None:
        records[1 + cut]["valid"] = False
    if second_sof is not None:
        records[1 + second_sof]["sof"] = True
    cycles = np.arange(200)
    cycles[11:] += gap
    return top.next_head_miss(records, 0, cycles, s, lanes)


def test_tail_status():
    # the third head leaves 65 cycles after the eof beat without a gap
    limit = 2 * 256 - 256 // 8
    assert tail_records(True, True, None, 0) is False
    for head in range(3):
        assert tail_records(True, True, head, 0) is True
    assert tail_records(True, True, None, limit - 65) is False
    assert tail_records(True, True, None, limit - 64) is True
    assert tail_records(False, False, None, 0) is True
    assert tail_records(True, False, None, 0) is True
    assert tail_records(True, True, None, 0, cut=40) is True
    assert tail_records(True, True, None, 0, second_sof=40) is True

    # end of stream
    from bitacc import top
    records = [dict(u=10, lane=1, valid=True, sof=False, eof=True, sb_first=False, sb_miss=False)]
    assert top.next_head_miss(records, 0, np.arange(40), 256, 8) is True


def test_turn_guard_erases_the_segment_before_a_change():
    from bitacc import xpose_out
    turn = np.array([0, 0, 0, 1, 1, 1, 1, 2])
    # changes after segments 2 and 6
    assert np.flatnonzero(xpose_out.turn_guard(turn)).tolist() == [1, 5]
    assert not xpose_out.turn_guard(np.array([0, 1, 1, 1])).any()
    assert not xpose_out.turn_guard(np.zeros(8, dtype=np.int64)).any()


def test_turn_edges_reach_past_the_change_and_the_guard():
    from bitacc import xpose_out
    s, period = 256, 32
    turn = np.array([0, 0, 0, 1, 1, 1, 1, 2])
    erase = np.zeros(8, dtype=bool)
    edge = xpose_out.turn_edges(turn, erase, s, period)
    expected = np.zeros(s, dtype=bool)
    # the change after segment 2 reaches the start of segment 3 and the end of segment 0, the change after
    # segment 6 the start of segment 7 and the end of segment 4
    expected[[96, 97, 98, 30, 31, 224, 225, 226, 158, 159]] = True
    assert np.array_equal(edge, expected)
    # an erased segment 3 after the change passes the reach on to the start of segment 4
    erase[3] = True
    expected[[128, 129, 130]] = True
    assert np.array_equal(xpose_out.turn_edges(turn, erase, s, period), expected)
    assert not xpose_out.turn_edges(np.zeros(8, dtype=np.int64), erase, s, period).any()


def test_turns_before_an_unclean_lane_are_erased_from_the_new_turn_on():
    from bitacc import xpose_out
    # three lanes, a change between segments 2 and 3 in lanes 0 and 2, the last lane never clean after it, and a
    # constant turn 2 in lane 1, which is no change
    turn = np.array([[[0, 0, 0, 1, 1, 1, 1, 1], [2] * 8, [0, 0, 0, 3, 3, 3, 3, 3]]] * 2)
    erase = np.zeros(turn.shape, dtype=bool)
    erase[:, [0, 2], 2] = True
    period = 4
    for next_clean in (True, False):
        erase[1, 1, 0] = not next_clean
        expected = np.zeros(turn.shape, dtype=bool)
        expected[:, 0, 3:] = not next_clean
        expected[:, 2, 3:] = True
        assert np.array_equal(xpose_out.turns_before_unclean(turn, erase), expected)
        slots = np.repeat(erase, period, axis=-1)
        assert np.array_equal(float_model.turns_before_unclean(turn, slots, period),
                              np.repeat(expected, period, axis=-1))


def test_a_lane_is_erased_whole_after_foreign_pilots_in_one_of_its_next_two_lanes():
    from bitacc import xpose_out
    lanes = 6
    for lane in range(lanes):
        for pol in range(2):
            foreign = np.zeros((2, lanes), dtype=bool)
            foreign[pol, lane] = True
            expected = np.zeros(lanes, dtype=bool)
            expected[max(lane - 2, 0):lane] = True
            expected[-1] |= lane == lanes - 1
            assert np.array_equal(xpose_out.shifted_lanes(foreign), expected)
            assert np.array_equal(float_model.shifted_lanes(foreign, np.zeros(2, bool)), expected)

            # the last lane also goes whole after the phase part of its end check
            last_end = np.zeros(2, dtype=bool)
            last_end[pol] = True
            expected = np.zeros(lanes, dtype=bool)
            expected[-1] = True
            assert np.array_equal(xpose_out.shifted_lanes(np.zeros((2, lanes), bool), last_end), expected)
            assert np.array_equal(float_model.shifted_lanes(np.zeros((2, lanes), bool), last_end), expected)


@pytest.mark.parametrize("qam", [False, True])
def test_foreign_pilots(qam):
    # head turn 1 in both lanes, lane 0 with all pilots on it, lane 1 with one pilot off it
    turn = np.array([[[1, 1, 1], [1, 2, 1]]])
    passed = np.ones(turn.shape, dtype=bool)
    strong = np.ones(turn.shape, dtype=bool)
    head_turn = np.array([[1, 1]])
    head_pass = np.array([[True, True]])
    assert slip.foreign_pilots(turn, passed, strong, head_turn, head_pass, qam).tolist() == [[False, True]]

    # a QPSK pilot in another turn without the guard margin is what noise gives, in QAM it is foreign
    strong[0, 1, 1] = False
    assert slip.foreign_pilots(turn, passed, strong, head_turn, head_pass, qam).tolist() == [[False, qam]]

    # a failed pilot with the head turn counts in QAM only, and a failed head decision always
    passed[0, 0, 2] = False
    assert slip.foreign_pilots(turn, passed, strong, head_turn, head_pass, qam).tolist() == [[qam, qam]]
    head_pass[0, 0] = False
    assert slip.foreign_pilots(turn, passed, strong, head_turn, head_pass, qam).tolist() == [[True, qam]]


def guarded(outcomes, strong, qam):
    """Erasure on readout: the rules of lds_slip with the strength of each opening pilot, and the guard segment
    before every change of turn."""
    from bitacc import xpose_out
    turn, passed = outcome_arrays(outcomes)
    applied, erase = slip.segment_turns(turn[None], passed[None], np.array(strong)[None])
    erase |= np.arange(turn.size) >= slip.tail_cut(turn[None], passed[None], qam)[..., None]
    float_outcomes = [(0, False, s) if value is F else (value, True, s) for value, s in zip(outcomes, strong)]
    float_turns, float_erase = float_model.slip_decisions(float_outcomes, qam)
    assert (applied[0].tolist(), erase[0].tolist()) == (list(float_turns), list(float_erase))
    return (erase | xpose_out.turn_guard(applied))[0]


# a -pi/2 step in segment 6 at N = 16, with the pilot before it read as the new turn or the pilot after it read
# as the old turn by noise; the segment that holds the step has two agreeing pilots either way
STEP_CASES = [
    ("early, weak", [0] * 6 + [1] * 10, 6, True),
    ("late", [0] * 8 + [1] * 8, 6, None),
]


@pytest.mark.parametrize("name, outcomes, wrong, weak", STEP_CASES)
def test_guard_erases_a_step_segment_misplaced_by_one_pilot(name, outcomes, wrong, weak):
    for qam in (False, True):
        strong = [True] * len(outcomes)
        if weak:
            strong[wrong] = False
        turns, erase = bitacc_rules(outcomes, qam)
        assert not erase[wrong]
        assert guarded(outcomes, strong, qam)[wrong]


def test_strong_first_pilot_of_a_new_turn_leaves_its_segment():
    outcomes = [0, 0, 0, 1, 1, 1, 1, 1]
    assert np.flatnonzero(guarded(outcomes, [True] * 8, False)).tolist() == [1, 2]
    weak = [True] * 8
    weak[3] = False
    assert np.flatnonzero(guarded(outcomes, weak, False)).tolist() == [1, 2, 3]
    # the head opens segment 0 and never counts as weak
    assert not guarded([2, 2, 2, 2], [False, True, True, True], False).any()


@pytest.mark.parametrize("deleted, head_chance", [(1, 13 / 64), (2, 7 / 16), (3, 1.0), (None, 13 / 64)])
def test_shifted_qpsk_sub_block_confirms_by_chance(deleted, head_chance):
    """A QPSK deletion in or before the head of a sub-block at N = 4. Every in-body pilot reads data and agrees with
    the head turn by chance (1/4 each). The head decision passes by chance (13/64) once no more than one head pilot
    stays in place, with 7/16 when two stay, and always with turn 0 when three stay."""
    draws, s, p_len = 6000, 256, 64
    rng = np.random.default_rng(17)
    seeds = rng.integers(1, 0x8000, draws)
    positions, reference = slip.pilot_reference(seeds, s, p_len, 0, 6, 1)
    sent = 64 * (2 * rng.integers(0, 2, (2, draws, s + 1, 2)) - 1)
    sent[:, :, positions] = reference

    # None shifts the whole sub-block by one symbol, as a deletion in the sub-block before it does
    if deleted is None:
        received = sent[:, :, 1:]
    else:
        received = np.delete(sent, deleted, axis=2)[:, :, :s]
    q = np.stack([-received[..., 1], received[..., 0]], axis=-1)
    turn, passed = slip.pilot_turns(received[:, :, positions], q[:, :, positions], reference, 0)
    votes = np.stack([((turn[..., :4] == k) & passed[..., :4]).sum(axis=-1) for k in range(4)])
    head_turn = np.argmax(votes, axis=0)
    head_pass = votes.max(axis=0) >= 3
    confirmed = head_pass & np.all(passed[..., 4:] & (turn[..., 4:] == head_turn[..., None]), axis=-1)
    if head_chance == 1.0:
        assert head_pass.all() and (head_turn == 0).all()

    expected = confirmed.size * head_chance * 0.25 ** 3
    assert abs(int(confirmed.sum()) - expected) < 4 * np.sqrt(expected) + 1


# rows of the end check table in the slip chapter: D, B, T and the expected e
END_EXAMPLES = [
    ("no slip", 236 - 230, -6, 0, 0, False),
    ("pll slip after the last pilot", 236 - 358, -6, 0, 384, True),
    ("bps unwrap step", 236 - 230, 4 + 128 * 3, 0, 394, True),
    ("pll slip turned by the pilots", 236 - 358, -6, 1, 0, False),
    ("near the bound", 236 - 230, 57, 0, 63, False),
    ("at the bound", 236 - 230, 58, 0, 64, True),
    ("upper bound", 0, 447, 0, 447, True),
    ("above the upper bound", 0, 448, 0, 448, False),
]

# 64-QAM fails from 7/64 turn on either side
END_EXAMPLES_64 = [
    ("noise near the bound", 236 - 230, 49, 0, 55, False),
    ("at the bound", 236 - 230, 50, 0, 56, True),
    ("upper bound", 0, 455, 0, 455, True),
    ("above the upper bound", 0, 456, 0, 456, False),
    ("lane turned by 45 degrees", 0, -64, 0, 448, True),
]


@pytest.mark.parametrize("name, d, b, t, e, fails", END_EXAMPLES)
@pytest.mark.parametrize("fmt", [0, 1])
def test_end_check_examples(name, d, b, t, e, fails, fmt):
    turn = np.full((2, 2, 8), t)
    pll_end = np.full((2, 2), d % 512)
    bps_angle = np.full((2, 2), b % 512)
    assert (slip.end_sum(pll_end, bps_angle, turn) == e).all()
    fail = slip.end_check(pll_end, bps_angle, turn, np.zeros(2, dtype=np.int64), fmt)
    assert (fail == fails).all()


@pytest.mark.parametrize("name, d, b, t, e, fails", END_EXAMPLES_64)
def test_end_check_examples_64qam(name, d, b, t, e, fails):
    turn = np.full((2, 2, 8), t)
    pll_end = np.full((2, 2), d % 512)
    bps_angle = np.full((2, 2), b % 512)
    assert (slip.end_sum(pll_end, bps_angle, turn) == e).all()
    fail = slip.end_check(pll_end, bps_angle, turn, np.zeros(2, dtype=np.int64), 2)
    assert (fail == fails).all()
    # the float model has no exact bound, so it is compared away from it
    if e not in (56, 456):
        theta = np.full((2, 2), 2 * np.pi * (-d % 512) / 512)
        angle = np.full((2, 2), 2 * np.pi * b / 512)
        float_fail, _ = float_model.end_check(theta, angle, turn, np.zeros((2, 2)), "64qam")
        assert (float_fail == fails).all()


def test_end_check_of_the_last_lane_waits_for_the_next_head():
    turn = np.zeros((2, 3, 8), dtype=np.int64)
    pll_end = np.array([[0, 0, (-230) % 512], [0, 0, (-230) % 512]])
    bps_angle = np.zeros((2, 3), dtype=np.int64)
    assert not slip.end_check(pll_end, bps_angle, turn, None, 0)[:, -1].any()
    assert not slip.end_check(pll_end, bps_angle, turn, np.array([230, 293]), 0)[:, -1].any()
    assert slip.end_check(pll_end, bps_angle, turn, np.array([358, 294]), 0)[:, -1].all()


def test_end_check_erases_the_last_two_segments_and_two_slots_before_them():
    from bitacc import xpose_out
    slots = xpose_out.end_slots(np.array([[True, False, True]]), 256, 64)
    assert slots[0, 0].tolist() == [False] * 126 + [True] * 130
    assert slots[0, 1].tolist() == [True] * 3 + [False] * 253
    assert slots[0, 2].tolist() == [False] * 126 + [True] * 130
    # at N = 2 the guard segment is segment 0
    assert xpose_out.end_slots(np.array([[True]]), 256, 128)[0, 0].all()


def test_end_check_of_the_last_lane_reaches_the_next_sof_head():
    from bitacc import xpose_out
    end_fail = np.zeros((2, 3), dtype=bool)
    assert not xpose_out.end_slots(end_fail, 256, 64)[:, 0].any()
    slots = xpose_out.end_slots(end_fail, 256, 64, previous_end=np.array([False, True]))
    assert not slots[0].any()
    assert slots[1, 0].tolist() == [True] * 3 + [False] * 253
    assert not slots[1, 1:].any()


def drift_traces(s=256, p=64, lanes=1):
    """Angles near 500 and a misfit of 40 on every symbol, and the reference of that misfit, against which a segment
    misfits from a mean of 54 on."""
    angle = np.full((2, lanes, s), 500, dtype=np.int64)
    fit = np.full((2, lanes, s), 40, dtype=np.int64)
    return angle, fit, slip.fit_reference(fit, p)


@pytest.mark.parametrize("narrow", [0, 1])
def test_walk_from_the_opening_pilot_drifts_a_segment_from_its_bound(narrow):
    bound = slip.WALK_BOUND[narrow]
    angle, fit, reference = drift_traces()
    # X: one symbol a bound away across the wrap at 512, Y: one unit short of the bound
    angle[0, 0, 100] = (500 + bound) % 512
    angle[1, 0, 100] = 500 - bound + 1
    flags = slip.drift(angle, fit, 256, 64, 2, narrow, reference)
    assert flags[0, 0].tolist() == [False, True, False, False]
    assert not flags[1].any()

    # a walk that lasts only the closing pilot drifts both segments next to it, and the last segment ends at S - 1
    angle, fit, reference = drift_traces()
    angle[0, 0, 128] = 500 - bound
    angle[1, 0, 255] = 500 + bound
    flags = slip.drift(angle, fit, 256, 64, 2, narrow, None)
    assert flags[0, 0].tolist() == [False, True, True, False]
    assert flags[1, 0].tolist() == [False, False, False, True]

    # a lane that stays turned from a pilot on drifts only the segment before that pilot
    angle, fit, reference = drift_traces()
    angle[0, 0, 64:] = 500 + 2 * bound
    assert slip.drift(angle, fit, 256, 64, 2, narrow, reference)[0, 0].tolist() == [True, False, False, False]


@pytest.mark.parametrize("p", [32, 64, 128])
def test_misfit_drifts_a_segment_from_its_ratio_to_the_reference(p):
    angle, fit, reference = drift_traces(512, p)
    assert reference.tolist() == [20480, 20480]
    # 27/20 of the mean of 40 is 54, above the floor of 52, so a segment needs 54 P
    fit[0, 0, p:2 * p] = 54
    fit[1, 0, p:2 * p] = fit[0, 0, p:2 * p]
    fit[1, 0, p] = 53
    # the last segment sums its own P symbols up to S - 1
    fit[1, 0, 512 - p:] = fit[0, 0, p:2 * p]
    flags = slip.drift(angle, fit, 512, p, 2, 0, reference)
    assert np.flatnonzero(flags[0, 0]).tolist() == [1]
    assert np.flatnonzero(flags[1, 0]).tolist() == [512 // p - 1]

    # without a reference only the walk judges
    assert not slip.drift(angle, fit, 512, p, 2, 0, None).any()


def test_the_reference_keeps_the_middle_segment_sums_of_lanes_0_to_7():
    fit = np.zeros((2, 16, 256), dtype=np.int64)
    fit[0, :8] = 9
    fit[0, 8:] = 31
    fit[1, 3, 7] = 30
    # four of the eight segment sums of each segment, and the largest is left out
    assert slip.fit_reference(fit, 64).tolist() == [9 * 4 * 256, 0]
    fit[1, 3, 7 + 64 * np.arange(4)] = 30
    fit[1, 4, 9 + 64 * np.arange(4)] = 20
    fit[1, 5, 11 + 64 * np.arange(4)] = 10
    assert slip.fit_reference(fit, 64).tolist() == [9 * 4 * 256, 4 * 10]
    # each segment is ranked on its own, and a lane that reads zero in segment 0 moves its middle down by one rank
    fit = np.zeros((2, 8, 512), dtype=np.int64)
    for lane in range(8):
        fit[:, lane] = lane + 1
    fit[:, 7, :128] = 0
    expected = (2 + 3 + 4 + 5) * 128 + (3 + 4 + 5 + 6) * 384
    assert slip.fit_reference(fit, 128).tolist() == [expected, expected]
    # with fewer lanes the group holds every lane, four lanes keep two and two lanes keep both
    assert slip.reference_shape(4) == (4, 2)
    assert slip.reference_shape(2) == (2, 2)
    assert slip.reference_shape(1) == (1, 1)
    angle = np.zeros((2, 4, 256), dtype=np.int64)
    fit = np.full((2, 4, 256), 4, dtype=np.int64)
    fit[:, 1, 100] = 127
    reference = slip.fit_reference(fit, 64)
    assert reference.tolist() == [2048, 2048]
    # the floor decides at this small mean: 2048 / (2 x 256 / 64) + 12 x 64 is 1024, against 345.6 from the ratio
    fit[:, 2, 64:128] = 16
    assert np.flatnonzero(slip.drift(angle, fit, 256, 64, 2, 0, reference)[:, 2].any(axis=0)).tolist() == [1]
    fit[:, 2, 64] = 15
    assert not slip.drift(angle, fit, 256, 64, 2, 0, reference).any()


@pytest.mark.parametrize("lost", [[5], [0, 5], [2, 3, 6]])
def test_lost_reference_lanes_leave_the_misfit_bound(lost):
    """One or two reference lanes without signal in a segment leave the reference as it was. A third raises it."""
    angle = np.full((2, 8, 512), 500, dtype=np.int64)
    fit = np.full((2, 8, 512), 40, dtype=np.int64)
    clean = slip.fit_reference(fit, 64)
    # lost lanes misfit at saturation in X and read zero misfit in Y
    for lane in lost:
        fit[0, lane] = 127
        fit[1, lane] = 0
    reference = slip.fit_reference(fit, 64)
    raised = len(lost) > 2
    assert (reference[0] > clean[0]) == raised
    assert (reference[1] < clean[1]) == raised
    # a segment at 27/20 of the mean of 40 drifts in the next superframe unless the reference rose
    judged = np.full((2, 8, 512), 40, dtype=np.int64)
    judged[:, 6, 128:192] = 54
    flags = slip.drift(angle, judged, 512, 64, 2, 0, reference)
    assert flags[0, 6].tolist() == [False, False, not raised] + [False] * 5
    assert np.flatnonzero(flags[1].ravel()).tolist() == [6 * 8 + 2]


def test_drift_is_64qam_only_and_erases_with_the_segment_rule():
    angle, fit, reference = drift_traces()
    angle[:, :, 30] = 200
    fit[:, :, 200:] = 127
    assert slip.drift(angle, fit, 256, 64, 2, 0, reference)[:, :, 0].all()
    assert slip.drift(angle, fit, 256, 64, 2, 0, reference)[:, :, 3].all()
    assert not slip.drift(angle, fit, 256, 64, 1, 0, reference).any()
    assert not slip.drift(angle, fit, 256, 64, 0, 0, reference).any()

    # clean outcomes: the flags of segments 0 to N - 2 erase without a turn, and that of the last segment is counted
    # here and erased on readout
    s, p = 256, 64
    drifted = np.zeros((2, 1, 4), dtype=bool)
    drifted[0, 0, 1] = True
    drifted[1, 0, 3] = True
    pq = np.zeros((2, 1, s, 2), dtype=np.int64)
    seeds = np.array([0x1234])
    cfg = fixed.Config(fmt=2, p_sel=1)
    positions, reference = slip.pilot_reference(seeds, s, p, 2, cfg.g, cfg.outer)
    pq[:, :, positions] = reference
    q = np.stack([-pq[..., 1], pq[..., 0]], axis=-1)
    events = {}
    turn, erase = slip.run(pq, q, seeds, cfg, s, events, drifted)
    assert not turn.any()
    assert erase[0, 0].tolist() == [False, True, False, False]
    assert not erase[1].any()
    assert events["seg_erased"] == 2

    from bitacc import xpose_out
    _, _, slots = xpose_out.readout(pq, q, turn, erase, np.zeros(1, bool), False, s, p, last_drift=drifted[..., -1])
    assert slots[0].tolist() == [False] * p + [True] * p + [False] * 2 * p
    assert slots[1].tolist() == [False] * 3 * p + [True] * p

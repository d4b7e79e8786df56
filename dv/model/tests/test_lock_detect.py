import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import recovery_stress  # noqa: E402
from bitacc import foe, pll, slip, top, xpose_out  # noqa: E402


def test_flag_at_the_limit_and_not_below():
    # QPSK at P = 64: 14 errors beyond the bound flag a segment, 13 do not, and an error at the bound does not count
    error = np.zeros((2, 8, 256), dtype=np.int64)
    error[0, 3, 64:78] = 81921
    error[0, 3, 128:141] = -81921
    error[1, 5, 192:256] = 81920
    error[1, 5, 0:63] = -81920
    expected = np.zeros((2, 8, 4), dtype=bool)
    expected[0, 3, 1] = True
    assert (pll.lock_flags(error, 0, 64) == expected).all()


def test_off_in_64qam_and_in_16qam_below_p128():
    error = np.full((2, 8, 256), -131072, dtype=np.int64)
    assert not pll.lock_flags(error, 2, 64).any()
    assert not pll.lock_flags(error, 2, 128).any()
    assert not pll.lock_flags(error, 1, 32).any()
    assert not pll.lock_flags(error, 1, 64).any()
    assert pll.lock_flags(error, 1, 128).all()
    assert pll.lock_flags(error, 0, 32).all()


def test_last_segment_goes_with_the_end_write():
    erase = np.zeros((2, 8, 4), dtype=bool)
    lock = np.zeros((2, 8, 4), dtype=bool)
    lock[0, 2, 1] = True
    lock[1, 7, 3] = True
    erased, end = slip.lock_erase(erase, lock)
    assert erased[0, 2, 1] and erased.sum() == 1
    assert end[1, 7] and end.sum() == 1


def without_shifted_lanes(monkeypatch):
    """The readout of lds_xpose_out without the erasure of shifted lanes, which also erases lanes whose pilots turn
    at random."""
    readout = xpose_out.readout

    def readout_without(*args, **kwargs):
        kwargs.pop("foreign", None)
        return readout(*args, **kwargs)

    monkeypatch.setattr(xpose_out, "readout", readout_without)


def test_lanes_that_do_not_track_are_erased(monkeypatch):
    # draw 1021 of the recovery stress: the acquisition word after a deletion is far off, so without the restart of
    # lost lanes they never pull in, and without the detector 31 segments leave wrong. The tracked word that lds_foe
    # now keeps there is set aside, so that the lanes still start from that word.
    restart = pll.lost_lanes
    keeps = foe.keeps
    pll.lost_lanes = lambda lock: np.zeros(np.shape(lock)[:-1], dtype=bool)
    foe.keeps = lambda tracked_word, mixed: False
    try:
        assert not recovery_stress.one(1021, 8)[1]["wrong"]
        with monkeypatch.context() as patch:
            without_shifted_lanes(patch)
            assert not recovery_stress.one(1021, 8)[1]["wrong"]
            top.Back.lock_detect = False
            assert recovery_stress.one(1021, 8)[1]["wrong"]
        top.Back.lock_detect = True
        pll.lost_lanes = restart

        # with the restart the lanes pull in and data follows, though later than three superframes
        verdict = recovery_stress.one(1021, 8)[1]
        assert not verdict["wrong"] and verdict["recoveries"][1]["data_after"] is not None
    finally:
        top.Back.lock_detect = True
        pll.lost_lanes = restart
        foe.keeps = keeps


def test_departure_from_the_group_median():
    # one lane 240,000 below seven at 0 departs from the median of 0, and a lane 196,608 above does not
    sample = np.zeros((2, 8), dtype=np.int64)
    sample[0, 3] = -240000
    sample[1, 5] = 196608
    centre = pll.group_centres(sample)
    assert (centre == 0).all()
    expected = np.zeros((2, 8), dtype=bool)
    expected[0, 3] = True
    assert (pll.departed_lanes(sample, centre, 2) == expected).all()
    assert (pll.departed_lanes(sample, centre, 1) == expected).all()
    assert not pll.departed_lanes(sample, centre, 0).any()
    assert not pll.unsettled_lanes(expected).any()

    # the median of an even group is the mean of its two middle samples, rounded down
    sample = np.array([[7, -3, 100, -50, 2, 9, -1000, 1]] * 2, dtype=np.int64)
    assert (pll.group_centres(sample) == 1).all()
    sample[1, 4] = -2
    assert (pll.group_centres(sample)[1] == -1).all()

    # three lanes 2,200 words off would move a group mean by 825 words and make the five others depart, while the
    # median stays with the five, which neither depart nor have their last segments erased
    sample = np.zeros((2, 8), dtype=np.int64)
    sample[0, :3] = 2200 * 256
    sample[1, :3] = 2200 * 256
    sample[1, 3:] = np.arange(5) * 100 * 256
    centre = pll.group_centres(sample)
    departed = pll.departed_lanes(sample, centre, 2)
    assert (centre[0] == 0).all() and (centre[1] == 350 * 256).all()
    assert departed[:, :3].all() and not departed[:, 3:].any()
    assert not pll.unsettled_lanes(departed).any()

    # when half a group departs, every lane of the group has its last segment erased
    sample = np.array([[1000, 1000, 1000, 0, 0, -1000, -1000, -1000]] * 2, dtype=np.int64) * 256
    sample[1, 5:] = 0
    departed = pll.departed_lanes(sample, pll.group_centres(sample), 2)
    assert departed.sum(axis=1).tolist() == [6, 3]
    assert pll.unsettled_lanes(departed)[0].all() and not pll.unsettled_lanes(departed)[1].any()

    # at 128 lanes each group of 16 has its own median, so a slope across the lanes departs no lane
    slope = np.tile(np.arange(128, dtype=np.int64) * 4000, (2, 1))
    assert not pll.departed_lanes(slope, pll.group_centres(slope), 2).any()
    assert pll.departed_lanes(slope, np.tile(np.median(slope, axis=1, keepdims=True).astype(np.int64), 128), 2).any()
    departed = np.zeros((2, 128), dtype=bool)
    departed[0, 16:23] = True
    departed[1, 32:40] = True
    unsettled = pll.unsettled_lanes(departed)
    assert not unsettled[0].any() and unsettled[1, 32:48].all() and unsettled[1].sum() == 16


def test_restart_bound_lies_inside_the_departure_bound():
    # a lane 150,000 from its median restarts without departing, and with half the group 360,000 off the median lies
    # between the clusters, so no lane departs but every lane restarts and the group counts as scattered
    sample = np.array([[150000] + [0] * 7, [360000] * 4 + [0] * 4], dtype=np.int64)
    centre = pll.group_centres(sample)
    assert centre[:, 0].tolist() == [0, 180000]
    assert not pll.departed_lanes(sample, centre, 2).any()
    restarted = pll.restarted_lanes(sample, centre, 2)
    assert restarted[0].tolist() == [True] + [False] * 7 and restarted[1].all()
    assert (pll.restarted_lanes(sample, centre, 1) == restarted).all()
    assert not pll.restarted_lanes(sample, centre, 0).any()
    scattered = pll.unsettled_lanes(restarted)
    assert not scattered[0].any() and scattered[1].all()

    # at 131,072 exactly a lane stays
    edge = np.array([[131072] + [0] * 7, [-131073] + [0] * 7], dtype=np.int64)
    assert pll.restarted_lanes(edge, pll.group_centres(edge), 2)[:, 0].tolist() == [False, True]


def test_departed_lanes_are_erased_and_restarted(monkeypatch):
    # draws 5571 and 2328 of the recovery stress leave a 64-QAM segment wrong without erasure unless the lane whose
    # sample left its group restarts from the group median
    for seed in (5571, 2328):
        assert not recovery_stress.one(seed, 8)[1]["wrong"]

    # the turn rule of lds_xpose_out also erases the wrong segment of draw 2328, so it is off from here
    monkeypatch.setattr(xpose_out, "turns_before_unclean", lambda turn, erase: np.zeros(np.shape(turn), bool))
    for seed in (5571, 2328):
        assert not recovery_stress.one(seed, 8)[1]["wrong"]
    # so is the erasure of shifted lanes, which also erases the lanes before a lane whose pilots turn at random
    without_shifted_lanes(monkeypatch)
    for seed in (5571, 2328):
        assert not recovery_stress.one(seed, 8)[1]["wrong"]
    # the drift rule of lds_slip erases these segments as well, so it is off for the rest
    monkeypatch.setattr(slip, "drift_rule", False)
    monkeypatch.setattr(pll.Lanes, "drift_check", False)
    assert recovery_stress.one(5571, 8)[1]["wrong"]

    # the deletion of draw 2328 puts data under head pilots, and with the pair test of the head phase its lanes no
    # longer reach the wrong segment, so the event is shown with every head summed over its four pilots
    monkeypatch.setattr(pll, "head_start", lambda x, y, freq: 0)
    assert recovery_stress.one(2328, 8)[1]["wrong"]


def test_held_flags_of_qpsk():
    # counts of one lane at P = 64 over two superframes, the first after a lock: the lane stays flagged until two
    # segments in a row count at most 8, the second of which is left unflagged, and flags again at 14
    first = np.array([3, 4, 2, 9, 14, 6, 5, 3])
    second = np.array([4, 13, 2, 2, 0, 14, 13, 12])
    hit = lambda count: count >= pll.LOCK_LIMIT[0][64]
    suspect = quiet = np.zeros((1, 1), dtype=bool)
    flags, suspect, quiet = pll.held_flags(first[None, None], hit(first)[None, None], 0, 64, suspect, quiet, True)
    assert flags[0, 0].tolist() == [True, False, False, False, True, True, False, False]
    assert not suspect[0, 0] and quiet[0, 0]
    flags, suspect, quiet = pll.held_flags(second[None, None], hit(second)[None, None], 0, 64, suspect, quiet,
                                           False)
    assert flags[0, 0].tolist() == [False, False, False, False, False, True, True, True]
    assert suspect[0, 0] and not quiet[0, 0]

    # a lane that is still suspect at the end of a superframe flags the first segment of the next one
    flags, _, _ = pll.held_flags(first[None, None], hit(first)[None, None], 0, 64, suspect, quiet, False)
    assert flags[0, 0, 0]

    # 16-QAM holds nothing, and its count flags at P = 128 alone
    flags, suspect, _ = pll.held_flags(first[None, None], hit(first)[None, None], 1, 64, suspect, quiet, True)
    assert (flags == hit(first)).all() and not suspect.any()


def test_next_segment_flags_the_one_before_at_p32_only():
    count = np.array([[[3, 10, 1, 1, 12, 0, 0, 0]]])
    hit = count >= 9
    none = np.zeros((1, 1), dtype=bool)
    flags, _, _ = pll.held_flags(count, hit, 0, 32, none, none, False)
    assert flags[0, 0].tolist() == [True, True, True, True, True, True, False, False]
    flags, _, _ = pll.held_flags(count, hit, 2, 32, none, none, False)
    assert flags[0, 0].tolist() == [True, True, False, True, True, False, False, False]
    flags, _, _ = pll.held_flags(count, count >= 9, 0, 64, none, none, False)
    assert flags[0, 0].tolist() == [False, True, True, False, True, True, False, False]


def test_held_flags_erase_the_turning_segment_of_draw_11065(monkeypatch):
    # draw 11065: lane 0 of X counts 8 in segment 2 of sub-block 0 while it turns, below the limit of 9 at P = 32,
    # and the segment leaves wrong without erasure unless the flag is held
    assert not recovery_stress.one(11065, 8)[1]["wrong"]

    # the erasure of shifted lanes also erases this lane, so it is left out to show the fault
    readout = xpose_out.readout

    def without_foreign(*args, **kwargs):
        kwargs.pop("foreign", None)
        return readout(*args, **kwargs)

    monkeypatch.setattr(xpose_out, "readout", without_foreign)
    assert not recovery_stress.one(11065, 8)[1]["wrong"]
    held = pll.Lanes.held
    pll.Lanes.held = False
    try:
        assert recovery_stress.one(11065, 8)[1]["wrong"] == [[1, 0, 0, 2, "insert", 5696]]
    finally:
        pll.Lanes.held = held

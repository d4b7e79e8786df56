import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import recovery_stress  # noqa: E402
from bitacc import foe, pll, slip, top  # noqa: E402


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


def test_lanes_that_do_not_track_are_erased():
    # draw 1021 of the recovery stress: the acquisition word after a deletion is far off, so without the restart of
    # lost lanes they never pull in, and without the detector 31 segments leave wrong. The tracked word that lds_foe
    # now keeps there is set aside, so that the lanes still start from that word.
    restart = pll.lost_lanes
    keeps = foe.keeps
    pll.lost_lanes = lambda lock: np.zeros(np.shape(lock)[:-1], dtype=bool)
    foe.keeps = lambda tracked_word, mixed: False
    try:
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


def test_departure_from_the_group_mean():
    # the example of the lds_pll chapter: one lane 240,000 below seven at 0 departs by 210,000 from the group mean
    sample = np.zeros((2, 8), dtype=np.int64)
    sample[0, 3] = -240000
    sample[1, 5] = 224000
    mean = pll.group_means(sample)
    assert (mean[0] == -30000).all() and (mean[1] == 28000).all()
    expected = np.zeros((2, 8), dtype=bool)
    expected[0, 3] = True
    assert (pll.departed_lanes(sample, mean, 2) == expected).all()
    assert (pll.departed_lanes(sample, mean, 1) == expected).all()
    assert not pll.departed_lanes(sample, mean, 0).any()

    # at 128 lanes each group of 16 has its own mean, so a slope across the lanes departs no lane
    slope = np.tile(np.arange(128, dtype=np.int64) * 4000, (2, 1))
    assert not pll.departed_lanes(slope, pll.group_means(slope), 2).any()
    assert pll.departed_lanes(slope, np.tile(slope.mean(axis=1, keepdims=True).astype(np.int64), 128), 2).any()


def test_departed_lanes_are_erased_and_restarted():
    # draws 5571 and 2328 of the recovery stress leave a 64-QAM segment wrong without erasure unless the lane whose
    # sample left its group restarts from the group mean
    for seed in (5571, 2328):
        assert not recovery_stress.one(seed, 8)[1]["wrong"]
        pll.Lanes.drift_check = False
        try:
            assert recovery_stress.one(seed, 8)[1]["wrong"]
        finally:
            pll.Lanes.drift_check = True

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from bitacc import bps, fixed  # noqa: E402


def test_rnd_is_round_half_up():
    assert list(fixed.rnd(np.array([-3, -1, 1, 3, 5, 6, -6, -7]), 1)) == [-1, 0, 1, 2, 3, 3, -3, -3]
    assert list(fixed.rnd(np.array([5, 6, -6, -7]), 2)) == [1, 2, -1, -2]
    assert list(fixed.rnd(np.array([7, -7]), 0)) == [7, -7]


def test_sat_and_wrap():
    assert list(fixed.sat(np.array([-5000, -2048, 2047, 2048]), 12)) == [-2048, -2048, 2047, 2047]
    assert list(fixed.wrap(np.array([2048, -2049, 4095]), 12)) == [-2048, 2047, -1]


def test_lfsr_from_seed_one():
    bits, state = fixed.lfsr_run(1, 15)
    assert list(bits) == [0] * 13 + [1, 1]
    assert state == 0x0003
    assert fixed.lfsr_step(0x7FFF) == 0x7FFE


def test_lfsr_is_maximal():
    state = 0x7FFF
    for count in range(1, 1 << 15):
        state = fixed.lfsr_step(state)
        if state == 0x7FFF:
            break
    assert count == (1 << 15) - 1


def test_pilot_positions():
    assert list(np.flatnonzero(fixed.pilot_positions(256, 64))) == [0, 1, 2, 3, 64, 128, 192]
    assert fixed.pilot_positions(512, 32).sum() == 4 + 15


def test_gray_labels():
    assert fixed.component_bits(np.arange(4), 2).tolist() == [[0, 0], [0, 1], [1, 1], [1, 0]]
    codes = ["".join(map(str, row)) for row in fixed.component_bits(np.arange(8), 3)]
    assert codes == ["000", "001", "011", "010", "110", "111", "101", "100"]


def test_slicer():
    assert list(fixed.slicer(np.array([0, -1, 100, 200, -300]), 1)) == [32, -32, 96, 96, -96]
    assert list(fixed.slicer(np.array([-500, 0, 63]), 0)) == [-64, 64, 64]
    assert list(fixed.slicer(np.array([0, 17, 33, 120, -120]), 2)) == [16, 16, 48, 112, -112]


def test_sincos_table():
    assert fixed.sincos(0) == (2047, 0)
    assert fixed.sincos(256 << 10) == (0, 2047)
    assert fixed.sincos(512 << 10) == (-2048, 0)
    assert fixed.sincos(768 << 10) == (0, -2048)
    assert fixed.table_index((1 << 20) - 511) == 0
    assert fixed.table_index(511) == 0
    assert fixed.table_index(512) == 1


def test_bps_coefficients_match_the_chapter_table():
    rows = {1: (1024, 13), 5: (1022, 63), 13: (1011, 163), 23: (983, 285), 31: (951, 380), 38: (915, 460),
            46: (865, 548), 54: (807, 630), 62: (742, 706)}
    for k, (cos_k, sin_k) in rows.items():
        assert tuple(bps.coefficients(k)) == (cos_k, sin_k)
        assert tuple(bps.coefficients(-k)) == (cos_k, -sin_k)


def test_bps_test_phases():
    assert list(bps.test_phases(0, 1)[[0, -1]]) == [-31, 31]
    assert list(bps.test_phases(0, 0)[[0, 15, 16]]) == [-62, -2, 2]
    assert list(bps.test_phases(1, 1)[[0, -1]]) == [-30, 30]
    assert list(bps.test_phases(1, 0)[[0, -1]]) == [-60, 60]


def test_quarter_turn_saturates():
    p = np.array([[-2048, 5]])
    q = np.array([[7, -9]])
    out_p, out_q = bps.quarter_turn(p, q, np.array([2]))
    assert out_p.tolist() == [[2047, -5]] and out_q.tolist() == [[-7, 9]]


def test_cordic_constants_and_angles():
    from bitacc import cordic
    assert list(cordic.ALPHA[[0, 1, 8, 15, 20, 23]]) == [2097152, 1238021, 10430, 81, 3, 0]
    for (x, y), expected in (((1000, 0), 0), ((0, 1000), 1 << 18), ((-1000, 0), 1 << 19),
                             ((1000, -1000), 7 << 17)):
        error = (int(cordic.angle(x, y)) - expected + (1 << 19)) % (1 << 20) - (1 << 19)
        assert abs(error) < 64
    phase = np.arange(0, 1 << 20, 4099)
    x = np.round(3000 * np.cos(2 * np.pi * phase / 2**20)).astype(np.int64)
    y = np.round(3000 * np.sin(2 * np.pi * phase / 2**20)).astype(np.int64)
    error = (cordic.angle(x, y, 18) - phase + (1 << 19)) % (1 << 20) - (1 << 19)
    assert np.abs(error).max() < 80

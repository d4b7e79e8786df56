import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import erasure_causes  # noqa: E402


def test_end_table_bins_and_the_checks_a_bound_of_a_sixteenth_turn_would_add():
    # end sums at the edges of both 64-QAM bounds, in 1/512 turn, and wrong bits of 378 at the edges of the bins
    e = np.array([31, -32, 32, -33, 55, -56, 56, -57, 120, 40, 40, 40, 40, 50, -40, 100])
    errors = np.array([0, 7, 8, 37, 38, 94, 95, 3, 30, 5, 5, 20, 200, 7, 0, 120])
    erased = np.zeros(e.size, dtype=bool)
    erased[[6, 7, 8, 10]] = True
    others = np.zeros(e.size, dtype=bool)
    others[[6, 10]] = True
    quarter = np.zeros(e.size, dtype=bool)
    quarter[[8, 14]] = True
    bits = np.full(e.size, 378)

    assert erasure_causes.end_bin(e).tolist() == [0, 0, 1, 1, 1, 1, 2, 2, 2, 1, 1, 1, 1, 1, 1, 2]
    assert erasure_causes.bit_bin(errors, bits).tolist() == [0, 0, 1, 1, 2, 2, 3, 0, 1, 0, 0, 1, 3, 0, 0, 3]

    table, added, false = erasure_causes.end_table(e, errors, bits, erased, others, quarter)
    assert table.tolist() == [[2, 0, 0, 0], [4, 3, 2, 1], [1, 1, 0, 2]]
    # the segment at index 10 is erased by another rule, so the bound of 1/16 turn adds nothing there
    assert added.tolist() == [3, 3, 2, 1]
    # index 6 is erased by another rule, index 8 leaves its last symbol in the wrong quarter and index 15 is wrong
    assert false.tolist() == [1, 0, 0, 0]


def test_drift_bounds_need_d_and_the_lean_on_one_side_inside_the_end_bound():
    # d, e and lean at the edges of the bounds of 42 and 50 on both sides, and e at the 7/64 turn bound, where -56
    # (456) passes the end check and 56 fails it
    d = np.array([42, 41, 42, 66, -42, -41, -42, 60, -60, 60, 60, -60, -60])
    e = np.array([20, 20, 20, 35, -20, -20, -20, 55, -55, 56, -10, -56, -57])
    lean = np.array([30, 30, 29, 45, -30, -30, -29, 0, 0, 0, 60, 0, 0])
    fires = erasure_causes.drift_fires(d, e, lean)
    assert fires.tolist() == [True, False, False, True, True, False, False, True, True, False, True, True, False]
    # the seed-401 segment of design review LP6 (d 66, e 35, lean 45) stays inside tighter bounds
    assert not erasure_causes.drift_fires(d, e, lean, 67, 50)[3]
    assert not erasure_causes.drift_fires(d, e, lean, 42, 81)[3]

import numpy as np

import foreign_seeds
from bitacc import fsync


def test_table_agrees_with_the_head_check():
    rng = np.random.default_rng(3)
    for threshold in (64, 96):
        foreign_seeds.spot_check(foreign_seeds.match_table(threshold), 0x7FFF, threshold, 512, 128, 8, rng)


def test_own_seed_matches_every_head_below_128():
    seeds = np.array([0x7FFF, 0x5555])
    for k in range(8):
        true = foreign_seeds.head_quarters(seeds, k, 512, 64)
        index = foreign_seeds.error_index(true, true)
        assert foreign_seeds.match_table(96)[index].all()
        assert not foreign_seeds.match_table(128)[index].any()


def test_head_quarters_follow_the_sub_block_state():
    for k in (0, 3, 7):
        state = fsync.sub_block_state(0x5555, k, 512, 32)
        assert (foreign_seeds.head_quarters([0x5555], k, 512, 32)[0] == fsync.quarters(state, 4)).all()


def test_escapes_are_counted_against_the_limit(capsys):
    foreign_seeds.main(["--seed", "0x7FFF", "--p", "128", "--thr", "80"])
    row = capsys.readouterr().out.splitlines()[-1].split()
    histogram = [int(count) for count in row[5:]]
    assert sum(histogram) == 32766
    assert int(row[3]) == histogram[0] + histogram[1] == 4

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from bitacc import foe, fsync, top, xpose_out  # noqa: E402
from bitacc.fixed import Config, lfsr_step, pilot_positions  # noqa: E402


def test_coarse_copy():
    assert fsync.coarse(np.array([-512, -9, -8, 7, 8, 247, 248, 511])).tolist() == [-16, -1, 0, 0, 1, 15, 15, 15]


def test_magnitude_and_quarter_turns():
    assert fsync.mag(np.array([[3, -8], [0, 0], [-5, 5]])).tolist() == [9, 0, 6]
    v = np.array([2, 1])
    assert [fsync.turn(v, k).tolist() for k in range(4)] == [[2, 1], [-1, 2], [-2, -1], [1, -2]]


def test_quarter_index_of_pilot_bits():
    # seed 1 yields thirteen zeros and then two ones: X pilot 0 is (0, 0), quarter 2
    assert fsync.quarters(1, 4)[0].tolist() == [2, 2]
    assert fsync.QUARTER[1, 1] == 0 and fsync.QUARTER[0, 1] == 1 and fsync.QUARTER[1, 0] == 3


def test_sub_block_lfsr_state():
    state = 0x2345
    for _ in range(4 * (3 + 256 // 32)):
        state = lfsr_step(state)
    assert fsync.sub_block_state(0x2345, 1, 256, 32) == state


def clean_stream(cfg, lanes, s, offset, superframes, rng):
    symbols = (2 * rng.integers(0, 4, size=(2, offset + superframes * lanes * s + 3 * lanes, 2)) - 3) * 32
    mask = pilot_positions(s, cfg.p)
    for index in range(superframes):
        state = cfg.seed
        for k in range(lanes):
            start = offset + (index * lanes + k) * s
            for n in np.flatnonzero(mask):
                for pol in range(2):
                    for dim in range(2):
                        state = lfsr_step(state)
                        symbols[pol, start + n, dim] = (2 * (state & 1) - 1) * 96
    count = symbols.shape[1] // lanes * lanes
    return np.moveaxis(symbols[:, :count].reshape(2, -1, lanes, 2), 0, 1)


def test_hunt_finds_the_superframe_and_locks():
    rng = np.random.default_rng(9)
    cfg = Config(fmt=1, s_half=1, p_sel=1, seed=0x1357)
    lanes, s, offset = 8, 256, 8 * 20 + 5
    beats = clean_stream(cfg, lanes, s, offset, 3, rng)
    records = fsync.run(beats, cfg, lanes, 512)
    hits = [record for record in records if record["hit"]]
    assert len(hits) == 1
    assert hits[0]["start"] == offset + (3 * s // lanes + 12) * lanes
    assert hits[0]["u"] == offset // lanes + 3 * s // lanes + 13
    sof = [record for record in records if record["sof"]]
    assert sof[0]["start"] == offset + lanes * s and sof[0]["first_after_lock"]
    sent = offset + 3 * lanes * s
    assert not any(record["sb_miss"] for record in records if record["valid"] and record["start"] < sent)


def rotate(beats, word):
    """Turns a stream of beats by a fixed frequency word, in stream order."""
    lanes = beats.shape[2]
    n = np.arange(beats.shape[0] * lanes).reshape(beats.shape[0], 1, lanes)
    angle = 2 * np.pi * word * n / 2**20
    x, y = beats[..., 0], beats[..., 1]
    turned = np.stack([x * np.cos(angle) - y * np.sin(angle), x * np.sin(angle) + y * np.cos(angle)], axis=-1)
    return np.clip(np.floor(turned + 0.5), -512, 511).astype(np.int64)


def test_foe_word_from_a_rotating_stream():
    rng = np.random.default_rng(4)
    cfg = Config(fmt=1, s_half=1, p_sel=1, seed=0x1357)
    lanes, s, offset = 8, 256, 8 * 7
    word = 3000
    beats = rotate(clean_stream(cfg, lanes, s, offset, 3, rng), word)
    records = fsync.run(beats, cfg, lanes, 512)
    symbols = np.moveaxis(beats, 0, 1).reshape(2, -1, 2)
    foe.run(records, symbols, lanes, 512)
    sof = [record for record in records if record["sof"]]
    assert abs(sof[0]["freq"] - word) < 120
    assert sof[0]["foe_delta"] == sof[0]["freq"]

    # the correction taken at an eof beat is the word change at the boundary that follows it
    pairs = [(record, records[index + 1]) for index, record in enumerate(records[:-1])
             if record["valid"] and record["eof"] and records[index + 1]["valid"]]
    assert pairs and all(end["foe_correction"] == start["foe_delta"] for end, start in pairs)
    assert pairs[0][0]["foe_correction"] == sof[1]["freq"] - sof[0]["freq"]


def test_output_flags():
    lanes, s, p_len = 4, 256, 64
    p = np.zeros((2, lanes, s, 2), dtype=np.int64)
    p[..., 0] = 5
    q = np.zeros_like(p)
    q[..., 1] = -2048
    turn = np.zeros((2, lanes, 4), dtype=np.int64)
    turn[1, 2, 3] = 3
    erase = np.zeros((2, lanes, 4), dtype=bool)
    erase[0, 0, 1] = True
    miss = np.array([False, False, True, False])
    value, pilot, slot_erase = xpose_out.readout(p, q, turn, erase, miss, False, s, p_len)
    assert pilot[:5].tolist() == [True, True, True, True, False] and pilot[64] and pilot[s]
    assert slot_erase[0, 64] and slot_erase[0, 127] and not slot_erase[0, 128] and not slot_erase[1, 64]
    assert slot_erase[:, s:3 * s].all() and not slot_erase[:, 3 * s:].any()

    # a missed or missing head of the next superframe erases the last sub-block only
    _, _, tail_erase = xpose_out.readout(p, q, turn, erase, miss, True, s, p_len)
    assert tail_erase[:, 3 * s:].all() and np.array_equal(tail_erase[:, :3 * s], slot_erase[:, :3 * s])
    assert value[1, 2 * s + 192].tolist() == [0, 2047] and value[1, 2 * s + 191].tolist() == [5, 0]


@pytest.mark.parametrize("lane", [0, 5])
def test_last_superframe_leaves(lane):
    rng = np.random.default_rng(11)
    cfg = Config(fmt=1, s_half=1, p_sel=1, seed=0x1357)
    lanes, s, offset = 8, 256, 8 * 20 + lane
    beats = clean_stream(cfg, lanes, s, offset, 3, rng)
    end = (offset + 3 * lanes * s) // lanes

    # lane 0: the last aligned beat is formed after the last input beat and leaves at once
    # other lanes: it waits for an input beat that carries the rest of its symbols
    records = fsync.run(beats[:end], cfg, lanes, 512)
    eof = [record for record in records if record["eof"]]
    assert (len(eof) == 2) == (lane == 0)
    assert records[-1]["u"] == (end if lane == 0 else end - 1)
    if lane == 0:
        assert eof[-1] is records[-1] and eof[-1]["start"] == end * lanes - lanes

    records = fsync.run(beats[:end + 1], cfg, lanes, 512)
    eof = [record for record in records if record["eof"]]
    assert len(eof) == 2 and eof[-1]["start"] == offset + 3 * lanes * s - lanes


def test_output_cycle_of_a_beat():
    cycles = np.array([0, 1, 5, 6])
    assert top.out_cycle(dict(u=2, lane=0), cycles) == 1 + 10
    assert top.out_cycle(dict(u=2, lane=3), cycles) == 5 + 9
    assert top.out_cycle(dict(u=3, lane=0), cycles) == top.out_cycle(dict(u=3, lane=1), cycles)

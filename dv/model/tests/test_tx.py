import numpy as np

import tx


def test_lfsr_period():
    state = tx.LFSR_MASK
    ones = 0
    for step in range(1, 2**15):
        state = tx.lfsr_step(state)
        ones += state & 1
        if state == tx.LFSR_MASK:
            break
    assert step == 2**15 - 1
    assert ones == 2**14


def test_lfsr_first_bits():
    # from 0x7FFF the feedback s[14] ^ s[13] stays 0 until the ones have shifted out
    expected = [0] * 14 + [1] + [0] * 13 + [1, 1, 0]
    bits, state = tx.lfsr_bits(0x7FFF, len(expected))
    assert bits.tolist() == expected
    assert state == 0x0006


def test_gray_labels():
    for m in (1, 2, 3):
        levels = tx.component_levels(m)
        labels = tx.component_to_bits(levels, m)
        assert np.all(np.sum(labels[1:] != labels[:-1], axis=1) == 1)
        assert np.array_equal(tx.bits_to_component(labels), levels)
    assert tx.component_to_bits([3, -1], 2).tolist() == [[1, 0], [0, 1]]
    assert tx.modulate(np.array([[1, 0, 0, 1]], dtype=np.uint8), 2)[0] == 3 - 1j


def test_hard_decisions_round_trip():
    rng = np.random.default_rng(5)
    for fmt in ("qpsk", "16qam", "64qam"):
        symbols, bits = tx.data_symbols(fmt, 1000, rng)
        assert np.array_equal(tx.demodulate_hard(symbols, tx.bits_per_dim(fmt)), bits)
        assert abs(np.mean(np.abs(symbols) ** 2) / tx.symbol_energy(fmt) - 1) < 0.05


def test_pilots():
    config = tx.FrameConfig("16qam", lanes=8, s=256, p=64, seed=0x7FFF)
    frame = tx.superframe(config, np.random.default_rng(1))
    mask = tx.pilot_mask(256, 64)
    assert np.flatnonzero(mask).tolist() == [0, 1, 2, 3, 64, 128, 192]

    bits, _ = tx.lfsr_bits(0x7FFF, 4 * 7 * 8)
    level = 3 * (2 * bits.astype(int) - 1).reshape(-1, 4)
    assert np.array_equal(frame.symbols[0, frame.pilot], level[:, 0] + 1j * level[:, 1])
    assert np.array_equal(frame.symbols[1, frame.pilot], level[:, 2] + 1j * level[:, 3])

    state = 0x7FFF
    for subblock in range(8):
        assert frame.lfsr_start[subblock] == state
        _, state = tx.lfsr_bits(state, 4 * 7)

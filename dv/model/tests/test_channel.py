import numpy as np
import pytest

import ber
import channel
import tx


@pytest.mark.parametrize("fmt, superframes", [("qpsk", 4), ("16qam", 2), ("64qam", 2)])
def test_awgn_slicer_matches_closed_form(fmt, superframes):
    snr = ber.closed_form_snr(fmt)
    received = channel.run(channel.Case(fmt=fmt, superframes=superframes, snr_db=snr))
    m = tx.bits_per_dim(fmt)
    data = ~received.pilot
    hard = tx.demodulate_hard(received.grid_input()[:, data], m)
    rate = np.mean(hard != received.bits[:, data, :2 * m])
    assert abs(rate / ber.closed_form(fmt, snr) - 1) < 0.1


def test_closed_form_reference_points():
    # QPSK is erfc(sqrt(Es/N0 / 2)) / 2 exactly
    assert ber.closed_form("qpsk", 9.8) == pytest.approx(0.5 * ber.erfc(np.sqrt(10**0.98 / 2)), rel=1e-12)
    assert ber.closed_form_snr("16qam") == pytest.approx(16.54, abs=0.01)
    assert ber.closed_form_snr("64qam") == pytest.approx(22.55, abs=0.01)


def test_imbalance_and_scale():
    case = channel.Case(fmt="16qam", lanes=8, s=256, superframes=1, gain_imbalance=[0.1, 0.0],
                        phase_imbalance_deg=[10.0, 0.0])
    received = channel.run(case)
    half = np.deg2rad(5.0)
    w = np.array([[np.cos(half), np.sin(half)], [np.sin(half), np.cos(half)]]) @ np.diag([0.9, 1.1])
    expected = w @ np.stack([received.symbols[0].real, received.symbols[0].imag])
    assert np.allclose(received.analog[0].real, expected[0]) and np.allclose(received.analog[0].imag, expected[1])
    assert np.array_equal(received.iq[1, :, 0], received.symbols[1].real.astype(int) * 32)


def test_skew_pulse():
    taps_i, taps_q = channel.skew_taps(0.2)
    center = channel.SKEW_SPAN
    assert taps_i.sum() == pytest.approx(1, abs=1e-3) and taps_q.sum() == pytest.approx(1, abs=1e-3)
    assert taps_q[center + 1] > 0 > taps_q[center - 1]
    assert np.allclose(taps_i, taps_q[::-1])
    assert np.allclose(channel.skew_taps(0.0)[0], np.eye(1, 2 * center + 1, center)[0], atol=1e-12)


def test_carrier():
    case = channel.Case(lanes=128, superframes=8, linewidth_hz=1e6, tone_hz=140e6, freq_offset_hz=-1.5e9,
                        tone_cross=200000)
    received = channel.run(case)
    walk = np.diff(received.theta - received.carrier)
    assert np.var(walk) == pytest.approx(2 * np.pi * 1e6 / channel.BAUD, rel=0.02)

    frequency = np.diff(received.carrier) * channel.BAUD / (2 * np.pi)
    assert frequency[200000] == pytest.approx(-1.5e9, abs=1e3)
    n = np.arange(0, frequency.size, 4096) + 0.5
    expected = -1.5e9 - 140e6 * np.sin(2 * np.pi * 35e3 / channel.BAUD * (n - 200000))
    assert np.allclose(frequency[::4096], expected, rtol=0, atol=1e3)
    assert frequency[200000 - 1000] > frequency[200000] > frequency[200000 + 1000]


def test_phase_step_and_offset():
    case = channel.Case(lanes=8, s=256, superframes=2, stream_offset=13, phase_steps=[[1000, np.pi / 2]])
    received = channel.run(case)
    assert received.iq.shape[1] % 8 == 0
    assert np.array_equal(received.symbols[:, 13:13 + 2048], received.frames[0].symbols)
    rotation = received.analog[0, 999:1002] / received.symbols[0, 999:1002]
    assert np.allclose(rotation, [1, 1j, 1j])


def test_gaps():
    case = channel.Case(lanes=8, s=256, superframes=3, stream_offset=5, gap_probability=0.1, gap_max=3,
                        directed_gaps=[[10, 7]], boundary_gap=[4, 2])
    received = channel.run(case)
    valid = received.valid
    assert valid.sum() == received.beats.shape[0]
    cycle = np.flatnonzero(valid)
    beat = (5 + 2048) // 8
    assert cycle[beat] - cycle[beat - 1] > 4 and cycle[beat + 1] - cycle[beat] > 2
    assert cycle[10] - cycle[9] > 7


def test_stimulus_packing(tmp_path):
    case = channel.Case(lanes=8, s=256, superframes=1)
    received = channel.run(case)
    channel.write_stimulus(received, tmp_path)
    line = (tmp_path / "in_data.hex").read_text().split()[0]
    word = int(line, 16)
    value = (word >> (20 * (8 + 2) + 10)) & 0x3FF
    assert value - (value >> 9) * 1024 == received.iq[1, 2, 1]

import numpy as np
import pytest

import ber
import channel
import float_model

# CI sizes: 3 superframes of 128 x 512 symbols for BER, 4 for C (2^18 symbols per polarization)

AWGN_SETTINGS = dict(narrow=True, b=32, m=48, kp_shift=6, ki_shift=12, iq_freeze=True, skew_freeze=True)


def test_awgn_matches_closed_form():
    snr = ber.closed_form_snr("16qam")
    received = channel.run(channel.Case(fmt="16qam", superframes=3, snr_db=snr))
    result = float_model.run(received, float_model.Settings(**AWGN_SETTINGS), skip=1)
    assert result.counted == 2 * 2 * 128 * (512 - 11) * 4
    assert abs(result.ber / ber.closed_form("16qam", snr) - 1) < 0.1


@pytest.fixture(scope="module")
def acceptance_awgn():
    # the registers of the impaired acceptance case, with C and skew adapting
    snr = ber.closed_form_snr("16qam")
    accept = channel.Case.load("qam16_impaired")
    received = channel.run(channel.Case(fmt="16qam", superframes=3, snr_db=snr))
    return snr, float_model.run(received, float_model.Settings(**accept.model), skip=1)


def test_awgn_with_the_profile_without_phase_noise():
    # the registers of the awgn case at LANES = 128, with C and skew adapting
    snr = ber.closed_form_snr("16qam")
    profile = channel.Case.load("qam16_awgn_profile")
    received = channel.run(channel.Case(fmt="16qam", superframes=3, snr_db=snr))
    result = float_model.run(received, float_model.Settings(**profile.model), skip=1)
    assert not profile.model.get("iq_freeze") and not profile.model.get("skew_freeze")
    assert abs(result.ber / ber.closed_form("16qam", snr) - 1) < 0.1


def test_adaptation_keeps_the_gain_in_awgn(acceptance_awgn):
    _, result = acceptance_awgn
    assert abs(result.c_final[:, [0, 1], [0, 1]].mean() - 1) < 0.004
    assert abs(result.taps[..., 3].mean() - 1) < 0.004


def test_ideal_stages_reproduce_the_slicer():
    snr = 18.0
    received = channel.run(channel.Case(fmt="16qam", lanes=8, superframes=2, snr_db=snr, gain_imbalance=0.05,
                                        phase_imbalance_deg=5.0, linewidth_hz=1e6, freq_offset_hz=1e9))
    genie = frozenset({"foe", "pll", "c", "bps"})
    result = float_model.run(received, float_model.Settings(genie=genie, skew_freeze=True))
    error = result.output[0] - received.symbols[0]
    assert np.mean(np.abs(error) ** 2) == pytest.approx(10 / 10 ** (snr / 10), rel=0.15)


def test_c_converges_to_symmetric_inverse():
    case = channel.Case(fmt="16qam", superframes=4, snr_db=25.0, gain_imbalance=0.1, phase_imbalance_deg=10.0,
                        linewidth_hz=1e6, freq_offset_hz=300e6)
    received = channel.run(case)
    result = float_model.run(received, float_model.Settings())

    # C is compared with the symmetric factor P of W^-1 = P U, because the rotation U goes to the PLL phase
    for pol in range(2):
        target, _ = float_model.symmetric_target(received.matrices[pol])
        distance = np.linalg.norm(result.c_final[pol] - target) / np.linalg.norm(target)
        assert distance < 0.02
        start = np.linalg.norm(np.eye(2) - target) / np.linalg.norm(target)
        assert start > 0.05


def test_phase_step_corrected_at_next_pilot():
    step_at = 2 * 4096 + 3 * 512 + 100
    case = channel.Case(fmt="16qam", lanes=8, s=512, p=64, superframes=4, snr_db=22.0, linewidth_hz=1e6,
                        phase_steps=[[step_at, np.pi / 2]])
    received = channel.run(case)
    result = float_model.run(received, float_model.Settings())
    turns = result.turns[2][:, 3]
    assert np.all(turns[:, :1] == 0) and np.all(turns[:, 2:] == 3)

    wrong = np.any(result.bits[:, :, :4] != received.bits[:, :, :4], axis=(0, 2)) & result.data
    wrong_at = np.flatnonzero(wrong)
    assert wrong_at.size and wrong_at.min() >= step_at and wrong_at.max() < step_at - 100 + 64 + 64

    # the segment holding the step is erased with the guard segment before it, and the skew fir reaches the first
    # three slots after it, because the pilot after the step passes with its full margin
    segment = np.zeros(result.erased.shape[1], dtype=bool)
    start = step_at - 100
    segment[start + 64:start + 128] = True
    guard = np.zeros_like(segment)
    guard[start:start + 64] = True
    guard[start + 128:start + 131] = True
    # the pilots of the stepped sub-block fail the head turn, so the two sub-blocks before it go whole as shifted
    shifted = np.zeros_like(segment)
    shifted[start - 2 * 512:start] = True
    assert np.array_equal(result.erased, np.stack([segment | guard | shifted] * 2))
    assert not np.any(wrong & ~segment)


def test_slip_one_symbol_before_pilot():
    step_at = 4096 + 5 * 512 + 2 * 64 - 1
    case = channel.Case(fmt="16qam", lanes=8, s=512, p=64, superframes=3, snr_db=22.0,
                        phase_steps=[[step_at, -np.pi / 2]])
    received = channel.run(case)
    result = float_model.run(received, float_model.Settings())
    turns = result.turns[1][:, 5]
    assert np.all(turns[:, :2] == 0) and np.all(turns[:, 2:] == 1)
    wrong = np.any(result.bits != received.bits, axis=2) & result.data
    assert np.array_equal(np.flatnonzero(wrong[0, 4096:]), [step_at - 4096])


def test_c_step_is_bounded_and_holds_the_off_diagonal():
    c = np.array([[[1.9, 0.1], [0.1, 1.0]], [[1.0, 0.2], [0.2, 1.0]]])
    step = np.array([[[0.5, 0.05], [0.05, 0.01]], [[0.01, 0.05], [0.05, -0.02]]])
    stepped = float_model.step_c(c, step)
    assert np.allclose(stepped[0], [[32767 / 16384, 0.1], [0.1, 1.01]])
    assert np.allclose(stepped[1], [[1.01, 0.25], [0.25, 0.98]])


def test_frequency_estimate_leaves_out_a_head_with_a_step():
    rng = np.random.default_rng(4)
    pilots = np.exp(1j * np.pi / 4) * 1j ** rng.integers(0, 4, size=(2, 7, 4))
    heads = pilots * np.exp(1j * 0.2 * np.arange(4))
    stepped = heads.copy()
    stepped[:, 3, 2:] *= 1j
    assert np.isclose(float_model.foe_estimate(heads, pilots), 0.2)
    assert np.isclose(float_model.foe_estimate(stepped, pilots), 0.2)

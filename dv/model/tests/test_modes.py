import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import channel  # noqa: E402
import modes  # noqa: E402
from bitacc import regs  # noqa: E402

S_MAX = modes.S_MAX


def fixed_case(**values):
    settings = dict(fmt="16qam", lanes=8, s=256, p=64, superframes=3, stream_offset=100, snr_db=20.0,
                    gain_imbalance=0.05, phase_imbalance_deg=3.0, skew=0.1, freq_offset_hz=1e8)
    settings.update(values)
    return channel.Case(**settings)


def test_one_format_matches_the_channel():
    case = fixed_case()
    cfg = regs.config_from_case(case, S_MAX)
    received, starts = modes.transmit(case, modes.frame_configs(case, cfg, cfg, case.superframes), {})
    reference = channel.run(case)
    assert list(starts) == [100 + n * 8 * 256 for n in range(3)]
    assert received.beats.shape == reference.beats.shape
    # the grid is applied before the channel here and after it in channel.run, so rounding may differ by one
    assert np.abs(received.beats - reference.beats).max() <= 1
    assert np.mean(received.beats == reference.beats) > 0.999


def test_each_superframe_on_its_own_grid():
    case = fixed_case(snr_db=None, gain_imbalance=0.0, phase_imbalance_deg=0.0, skew=0.0, freq_offset_hz=0.0)
    before = regs.config_from_case(case, S_MAX)
    after = regs.with_fields(before, modes.register_fields({"fmt": "64qam", "p": 128}))
    configs = modes.frame_configs(case, before, after, 2)
    assert [(config.fmt, config.p) for config in configs] == [(1, 64), (1, 64), (2, 128)]
    received, starts = modes.transmit(case, configs, {})
    values = received.iq[..., 0]
    assert set(np.unique(np.abs(values[:, starts[1]:starts[2]]))) == {32, 96}
    assert set(np.unique(np.abs(values[:, starts[2]:starts[2] + 8 * 256]))) <= {16, 48, 80, 112}


def test_register_fields():
    assert modes.register_fields({"fmt": "qpsk", "p": 32, "s": 256}) == {"fmt": 0, "p_sel": 0, "s_half": 1}
    assert modes.register_fields({"s": S_MAX, "b": 16}) == {"s_half": 0, "b": 16}

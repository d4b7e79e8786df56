import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from bitacc import regs  # noqa: E402
from bitacc.fixed import Config  # noqa: E402


def test_default_configuration_writes_the_reset_values():
    writes = dict(regs.config_writes(Config()))
    expected = {0x010: 0x101, 0x014: 0x7FFF, 0x018: 0x606884, 0x01C: 0x41, 0x020: 0xA04, 0x024: 0x20, 0x028: 0x8,
                0x030: 0x4000, 0x034: 0x4000_0000, 0x038: 0x4000, 0x03C: 0x4000_0000, 0x040: 0xA,
                0x044: 0x0400_0040, 0x084: 0x0400_0000, 0x094: 0x400, 0x0A0: 0x0400_0000, 0x0B0: 0x400,
                0x100: 1}
    for addr in range(0x080, 0x0B8, 4):
        expected.setdefault(addr, 0)
    assert writes == expected


def test_fields_and_load_bits():
    cfg = Config(fmt=2, s_half=1, p_sel=2, bps_m=48, bps_b16=1, bps_narrow=1, iq_freeze=(0, 1), pll_joint=1,
                 iq_c=((0x4100, -5, -5, 0x3F00), (0x4000, 0, 0, 0x4000)), iq_load=1, skew_load=1)
    writes = dict(regs.config_writes(cfg))
    assert writes[0x010] == 0x212
    assert writes[0x024] == 0x330
    assert writes[0x028] == 0x208
    assert writes[0x020] == 0x1_0A04
    assert writes[0x030] == 0xFFFB_4100 and writes[0x034] == 0x3F00_FFFB
    assert writes[0x100] == 7


def test_case_settings_map_to_fields():
    class Case:
        fmt = "qpsk"
        s = 256
        p = 128
        seed = 99
        model = {"narrow": True, "b": 16, "m": 16, "kp_shift": 6, "ki_shift": 12, "iq_freeze": True}
    cfg = regs.config_from_case(Case, 512)
    assert (cfg.fmt, cfg.s_half, cfg.p_sel, cfg.seed) == (0, 1, 2, 99)
    assert (cfg.bps_narrow, cfg.bps_b16, cfg.bps_m, cfg.pll_kp, cfg.pll_ki, cfg.iq_freeze) == (1, 1, 16, 6, 12, (1, 1))

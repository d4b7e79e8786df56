from .fixed import Config

ID_VALUE = 0x4C44_5331
COMMIT = 0x100


def tap_writes(taps):
    flat = [taps[pol][dim][n] & 0xFFF for pol in range(2) for dim in range(2) for n in range(7)]
    return [(0x080 + 4 * index, flat[2 * index] | (flat[2 * index + 1] << 16)) for index in range(14)]


def config_writes(cfg):
    c = [[value & 0xFFFF for value in cfg.iq_c[pol]] for pol in range(2)]
    writes = [
        (0x010, cfg.fmt | (cfg.s_half << 4) | (cfg.p_sel << 8)),
        (0x014, cfg.seed),
        (0x018, cfg.sync_k | (cfg.sync_l << 4) | (cfg.hunt_thr << 8) | (cfg.check_thr << 16)),
        (0x01C, cfg.foe_track | (cfg.foe_shift << 4)),
        (0x020, cfg.pll_kp | (cfg.pll_ki << 8) | (cfg.pll_joint << 16)),
        (0x024, cfg.bps_m | (cfg.bps_b16 << 8) | (cfg.bps_narrow << 9)),
        (0x028, cfg.iq_mu | (cfg.iq_freeze[0] << 8) | (cfg.iq_freeze[1] << 9)),
        (0x030, c[0][0] | (c[0][1] << 16)),
        (0x034, c[0][2] | (c[0][3] << 16)),
        (0x038, c[1][0] | (c[1][1] << 16)),
        (0x03C, c[1][2] | (c[1][3] << 16)),
        (0x040, cfg.skew_mu | (cfg.skew_freeze << 8)),
        (0x044, cfg.llr_scale | (cfg.noise_default << 16)),
    ]
    writes += tap_writes(cfg.skew_taps)
    writes.append((COMMIT, 1 | (cfg.iq_load << 1) | (cfg.skew_load << 2)))
    return writes


ALIASES = {"narrow": "bps_narrow", "m": "bps_m", "kp_shift": "pll_kp", "ki_shift": "pll_ki", "joint": "pll_joint",
           "iq_mu_shift": "iq_mu", "skew_mu_shift": "skew_mu"}


def with_fields(cfg, fields):
    fields = dict(fields)
    if "b" in fields:
        fields["bps_b16"] = int(fields.pop("b") == 16)
    fields = {ALIASES.get(name, name): value for name, value in fields.items()}
    fields = {name: value for name, value in fields.items() if name in Config.__dataclass_fields__}
    for name in ("bps_narrow", "skew_freeze", "pll_joint", "iq_load", "skew_load", "foe_track"):
        if name in fields:
            fields[name] = int(fields[name])
    if "iq_freeze" in fields:
        freeze = fields["iq_freeze"]
        fields["iq_freeze"] = (int(freeze), int(freeze)) if isinstance(freeze, (bool, int)) else tuple(freeze)
    if "iq_c" in fields:
        fields["iq_c"] = tuple(tuple(row) for row in fields["iq_c"])
    if "skew_taps" in fields:
        fields["skew_taps"] = tuple(tuple(tuple(row) for row in dim) for dim in fields["skew_taps"])
    return cfg.copy(**fields)


def config_from_case(case, s_max):
    fmt = {"qpsk": 0, "16qam": 1, "64qam": 2}[case.fmt.lower()] if isinstance(case.fmt, str) else int(case.fmt)
    p_sel = {32: 0, 64: 1, 128: 2}[case.p]
    return with_fields(Config(fmt=fmt, s_half=int(case.s != s_max), p_sel=p_sel, seed=case.seed), case.model)

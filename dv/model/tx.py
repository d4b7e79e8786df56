from dataclasses import dataclass, field

import numpy as np

LFSR_MASK = 0x7FFF
HEAD_PILOTS = 4

FORMAT_CODES = {"qpsk": 0, "16qam": 1, "64qam": 2}
BITS_PER_DIM = (1, 2, 3)
GRID_SHIFT = (6, 5, 4)
OUTER_LEVEL = (1, 3, 7)


def format_code(fmt):
    if isinstance(fmt, str):
        return FORMAT_CODES[fmt.lower()]
    return int(fmt)


def bits_per_dim(fmt):
    return BITS_PER_DIM[format_code(fmt)]


def grid_shift(fmt):
    return GRID_SHIFT[format_code(fmt)]


def outer_level(fmt):
    return OUTER_LEVEL[format_code(fmt)]


def symbol_energy(fmt):
    m = bits_per_dim(fmt)
    return 2.0 * (4**m - 1) / 3.0


# lfsr x^15 + x^14 + 1


def lfsr_step(state):
    bit = ((state >> 14) ^ (state >> 13)) & 1
    return ((state << 1) & LFSR_MASK) | bit


def lfsr_bits(state, count):
    bits = np.empty(count, dtype=np.uint8)
    for index in range(count):
        state = lfsr_step(state)
        bits[index] = state & 1
    return bits, state


# gray labelling


def gray(level_index):
    return level_index ^ (level_index >> 1)


def gray_inverse(code):
    code = np.asarray(code).copy()
    shift = code >> 1
    while np.any(shift):
        code ^= shift
        shift >>= 1
    return code


def component_levels(m):
    return 2 * np.arange(2**m) - 2**m + 1


def bits_to_component(bits):
    m = bits.shape[-1]
    code = np.zeros(bits.shape[:-1], dtype=np.int64)
    for position in range(m):
        code = (code << 1) | bits[..., position].astype(np.int64)
    return 2 * gray_inverse(code) - 2**m + 1


def component_to_bits(level, m):
    index = (np.asarray(level, dtype=np.int64) + 2**m - 1) // 2
    code = gray(index)
    return np.stack([(code >> (m - 1 - position)) & 1 for position in range(m)], axis=-1).astype(np.uint8)


def modulate(bits, m):
    in_phase = bits_to_component(bits[..., :m])
    quadrature = bits_to_component(bits[..., m:])
    return in_phase + 1j * quadrature


def demodulate_hard(symbols, m):
    limit = 2**m - 1
    in_phase = np.clip(2 * np.floor(np.real(symbols) / 2) + 1, -limit, limit)
    quadrature = np.clip(2 * np.floor(np.imag(symbols) / 2) + 1, -limit, limit)
    return np.concatenate([component_to_bits(in_phase, m), component_to_bits(quadrature, m)], axis=-1)


# framing


def pilot_mask(s, p):
    position = np.arange(s)
    return (position < HEAD_PILOTS) | ((position % p == 0) & (position > 0))


@dataclass
class FrameConfig:
    fmt: int = 1
    lanes: int = 128
    s: int = 512
    p: int = 64
    seed: int = LFSR_MASK

    def __post_init__(self):
        self.fmt = format_code(self.fmt)
        if self.s % self.lanes or self.s % self.p or not 0 < self.seed <= LFSR_MASK:
            raise ValueError("bad frame configuration")

    @property
    def symbols(self):
        return self.lanes * self.s

    @property
    def m(self):
        return BITS_PER_DIM[self.fmt]


@dataclass
class Superframe:
    config: FrameConfig
    symbols: np.ndarray
    bits: np.ndarray
    pilot: np.ndarray
    lfsr_start: np.ndarray
    extra: dict = field(default_factory=dict)


def pilot_values(config, state=None):
    mask = pilot_mask(config.s, config.p)
    per_subblock = int(mask.sum())
    count = config.lanes * per_subblock
    state = config.seed if state is None else state

    starts = np.empty(config.lanes, dtype=np.int64)
    bits = np.empty((count, 4), dtype=np.uint8)
    for subblock in range(config.lanes):
        starts[subblock] = state
        chunk, state = lfsr_bits(state, 4 * per_subblock)
        bits[subblock * per_subblock:(subblock + 1) * per_subblock] = chunk.reshape(per_subblock, 4)

    outer = OUTER_LEVEL[config.fmt]
    level = outer * (2 * bits.astype(np.int64) - 1)
    values = np.stack([level[:, 0] + 1j * level[:, 1], level[:, 2] + 1j * level[:, 3]])
    pilot_bits = np.stack([bits[:, 0:2], bits[:, 2:4]])
    return values, pilot_bits, starts


def superframe(config, rng):
    m = config.m
    n = config.symbols
    pilot = np.tile(pilot_mask(config.s, config.p), config.lanes)

    bits = rng.integers(0, 2, size=(2, n, 2 * m), dtype=np.uint8)
    symbols = modulate(bits, m).astype(np.complex128)

    values, pilot_bits, starts = pilot_values(config)
    symbols[:, pilot] = values
    bits[:, pilot, :] = 0
    bits[:, pilot, 0:2] = pilot_bits
    return Superframe(config, symbols, bits, pilot, starts)


def data_symbols(fmt, count, rng):
    m = bits_per_dim(fmt)
    bits = rng.integers(0, 2, size=(2, count, 2 * m), dtype=np.uint8)
    return modulate(bits, m).astype(np.complex128), bits


def transmit(configs, seed=1):
    rng = np.random.default_rng(seed)
    return [superframe(config, rng) for config in configs]


def concatenate(frames):
    symbols = np.concatenate([frame.symbols for frame in frames], axis=1)
    pilot = np.concatenate([frame.pilot for frame in frames])
    width = max(frame.bits.shape[-1] for frame in frames)
    bits = np.zeros((2, symbols.shape[1], width), dtype=np.uint8)
    start = 0
    for frame in frames:
        bits[:, start:start + frame.config.symbols, :frame.bits.shape[-1]] = frame.bits
        start += frame.config.symbols
    return symbols, bits, pilot

import json
from dataclasses import dataclass, field, fields
from pathlib import Path

import numpy as np

import tx

BAUD = 51.2e9
IQ_W = 10
SKEW_ROLLOFF = 0.2
SKEW_SPAN = 12

CASE_DIR = Path(__file__).resolve().parents[1] / "tests" / "cases"


def per_pol(value):
    value = np.atleast_1d(np.asarray(value, dtype=float))
    return np.broadcast_to(value, (2,)).copy()


def imbalance_matrix(gain, phase_deg):
    half = np.deg2rad(phase_deg) / 2
    mixing = np.array([[np.cos(half), np.sin(half)], [np.sin(half), np.cos(half)]])
    return mixing @ np.diag([1 - gain, 1 + gain])


def raised_cosine(t, rolloff=SKEW_ROLLOFF):
    t = np.asarray(t, dtype=float)
    denominator = 1 - (2 * rolloff * t) ** 2
    singular = np.abs(denominator) < 1e-9
    safe = np.where(singular, 1.0, denominator)
    value = np.sinc(t) * np.cos(np.pi * rolloff * t) / safe
    return np.where(singular, np.pi / 4 * np.sinc(1 / (2 * rolloff)), value)


def skew_taps(tau):
    # I leads by tau/2 and Q lags by tau/2, so each rail carries half the skew
    k = np.arange(-SKEW_SPAN, SKEW_SPAN + 1)
    return raised_cosine(k + tau / 2), raised_cosine(k - tau / 2)


def apply_skew(symbols, tau):
    if tau == 0:
        return symbols.copy()
    taps_i, taps_q = skew_taps(tau)
    in_phase = np.convolve(symbols.real, taps_i)[SKEW_SPAN:SKEW_SPAN + symbols.size]
    quadrature = np.convolve(symbols.imag, taps_q)[SKEW_SPAN:SKEW_SPAN + symbols.size]
    return in_phase + 1j * quadrature


def apply_matrix(matrix, symbols):
    in_phase = matrix[0, 0] * symbols.real + matrix[0, 1] * symbols.imag
    quadrature = matrix[1, 0] * symbols.real + matrix[1, 1] * symbols.imag
    return in_phase + 1j * quadrature


@dataclass
class Case:
    name: str = "default"
    fmt: str = "16qam"
    lanes: int = 128
    s: int = 512
    p: int = 64
    seed: int = 0x7FFF
    superframes: int = 4
    seed_changes: dict = field(default_factory=dict)
    snr_db: float | None = None
    gain_imbalance: float | list = 0.0
    phase_imbalance_deg: float | list = 0.0
    skew: float | list = 0.0
    linewidth_hz: float = 0.0
    tone_hz: float = 0.0
    tone_freq_hz: float = 35e3
    tone_cross: int | None = None
    freq_offset_hz: float = 0.0
    phase_steps: list = field(default_factory=list)
    stream_offset: int = 0
    gap_probability: float = 0.0
    gap_max: int = 4
    directed_gaps: list = field(default_factory=list)
    boundary_gap: list = field(default_factory=list)
    data_seed: int = 1
    noise_seed: int = 2
    phase_seed: int = 3
    gap_seed: int = 4
    model: dict = field(default_factory=dict)

    @classmethod
    def load(cls, name_or_path, **overrides):
        path = Path(name_or_path)
        if not path.suffix:
            path = CASE_DIR / f"{name_or_path}.json"
        values = json.loads(path.read_text())
        values.setdefault("name", path.stem)
        values.update(overrides)
        known = {item.name for item in fields(cls)}
        unknown = set(values) - known
        if unknown:
            raise ValueError(f"unknown case keys {sorted(unknown)}")
        return cls(**values)

    def frame_configs(self):
        seed = self.seed
        configs = []
        for index in range(self.superframes):
            seed = int(self.seed_changes.get(str(index), seed))
            configs.append(tx.FrameConfig(self.fmt, self.lanes, self.s, self.p, seed))
        return configs


@dataclass
class Received:
    case: Case
    frames: list
    symbols: np.ndarray
    bits: np.ndarray
    pilot: np.ndarray
    offset: int
    theta: np.ndarray
    carrier: np.ndarray
    matrices: np.ndarray
    analog: np.ndarray
    iq: np.ndarray
    beats: np.ndarray
    valid: np.ndarray

    @property
    def fmt(self):
        return tx.format_code(self.case.fmt)

    @property
    def grid(self):
        return float(2 ** tx.grid_shift(self.fmt))

    def grid_input(self):
        return (self.iq[..., 0] + 1j * self.iq[..., 1]) / self.grid


def carrier_phase(case, count, rng):
    n = np.arange(count)
    step = rng.normal(0.0, np.sqrt(2 * np.pi * case.linewidth_hz / BAUD), count)
    walk = np.cumsum(step)

    # tone_hz is the peak frequency deviation, so the phase swing is tone_hz / tone_freq_hz radians. The
    # deviation crosses zero on its steepest (falling) slope at symbol tone_cross, by default mid-stream.
    cross = count // 2 if case.tone_cross is None else case.tone_cross
    tone = np.zeros(count)
    if case.tone_hz:
        tone = case.tone_hz / case.tone_freq_hz * np.cos(2 * np.pi * case.tone_freq_hz / BAUD * (n - cross))

    carrier = 2 * np.pi * case.freq_offset_hz / BAUD * n + tone
    theta = walk + carrier
    for position, angle in case.phase_steps:
        theta[position:] += angle
    return theta, carrier


def gap_pattern(case, beats, starts):
    rng = np.random.default_rng(case.gap_seed)
    before = np.zeros(beats, dtype=np.int64)
    if case.gap_probability:
        hit = rng.random(beats) < case.gap_probability
        before[hit] += rng.integers(1, case.gap_max + 1, size=int(hit.sum()))
    for beat, length in case.directed_gaps:
        if beat < beats:
            before[beat] += length
    if case.boundary_gap:
        ahead, behind = case.boundary_gap
        for start in starts[1:]:
            beat = start // case.lanes
            before[beat] += ahead
            if beat + 1 < beats:
                before[beat + 1] += behind

    valid = np.zeros(beats + int(before.sum()), dtype=bool)
    valid[np.cumsum(before + 1) - 1] = True
    return valid


def run(case):
    fmt = tx.format_code(case.fmt)
    configs = case.frame_configs()
    rng = np.random.default_rng(case.data_seed)
    frames = [tx.superframe(config, rng) for config in configs]
    body, bits, pilot = tx.concatenate(frames)

    # stream offset and padding to whole beats
    lanes = case.lanes
    lead, lead_bits = tx.data_symbols(fmt, case.stream_offset, rng)
    total = case.stream_offset + body.shape[1]
    tail_count = (-total) % lanes
    tail, tail_bits = tx.data_symbols(fmt, tail_count, rng)
    symbols = np.concatenate([lead, body, tail], axis=1)
    width = bits.shape[-1]
    bits = np.concatenate([lead_bits[..., :width], bits, tail_bits[..., :width]], axis=1)
    pilot = np.concatenate([np.zeros(case.stream_offset, bool), pilot, np.zeros(tail_count, bool)])
    count = symbols.shape[1]

    # skew and imbalance per polarization
    gains = per_pol(case.gain_imbalance)
    phases = per_pol(case.phase_imbalance_deg)
    skews = per_pol(case.skew)
    matrices = np.stack([imbalance_matrix(gains[pol], phases[pol]) for pol in range(2)])
    shaped = np.stack([apply_matrix(matrices[pol], apply_skew(symbols[pol], skews[pol])) for pol in range(2)])

    # both polarizations share one laser, and Es/N0 refers to the ideal data constellation before W
    theta, carrier = carrier_phase(case, count, np.random.default_rng(case.phase_seed))
    analog = shaped * np.exp(1j * theta)
    if case.snr_db is not None:
        noise_rng = np.random.default_rng(case.noise_seed)
        sigma = np.sqrt(tx.symbol_energy(fmt) / 10 ** (case.snr_db / 10) / 2)
        analog = analog + sigma * (noise_rng.standard_normal((2, count)) + 1j * noise_rng.standard_normal((2, count)))

    # input grid and 10-bit quantization
    grid = 2 ** tx.grid_shift(fmt)
    limit = 2 ** (IQ_W - 1)
    scaled = np.stack([analog.real, analog.imag], axis=-1) * grid
    iq = np.clip(np.floor(scaled + 0.5), -limit, limit - 1).astype(np.int64)

    beats = iq.reshape(2, count // lanes, lanes, 2).transpose(1, 0, 2, 3)
    starts = case.stream_offset + np.arange(len(frames)) * case.lanes * case.s
    valid = gap_pattern(case, beats.shape[0], starts)
    return Received(case, frames, symbols, bits, pilot, case.stream_offset, theta, carrier, matrices, analog, iq, beats,
                    valid)


def pack_beat(beat):
    lanes = beat.shape[1]
    mask = (1 << IQ_W) - 1
    word = 0
    for pol in range(2):
        for slot in range(lanes):
            field_value = (int(beat[pol, slot, 0]) & mask) | ((int(beat[pol, slot, 1]) & mask) << IQ_W)
            word |= field_value << (2 * IQ_W * (pol * lanes + slot))
    return word


def write_stimulus(received, directory):
    directory = Path(directory)
    directory.mkdir(parents=True, exist_ok=True)
    digits = (4 * IQ_W * received.case.lanes + 3) // 4
    with open(directory / "in_data.hex", "w") as handle:
        for beat in received.beats:
            handle.write(f"{pack_beat(beat):0{digits}x}\n")
    with open(directory / "in_valid.hex", "w") as handle:
        handle.writelines("1\n" if flag else "0\n" for flag in received.valid)

#!/usr/bin/env python3
"""Top-level cases with one run-time mode change under traffic, run through the unchanged bit-accurate model."""
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import channel  # noqa: E402
import directed  # noqa: E402
import make_vectors  # noqa: E402
import tx  # noqa: E402
from bitacc import regs, top  # noqa: E402
from bitacc.fixed import C_W, sat  # noqa: E402
from bitacc.fsync import LOCK  # noqa: E402
from bitacc.skew import ACC_W, DELAY  # noqa: E402

S_MAX = make_vectors.S_MAX
C_READ = 0x120
TAP_READ = 0x140
SNAPSHOT = 0x110
IRQ_STATUS = 0x108
IRQ_C_SAT = 1 << 7
IRQ_SKEW_SAT = 1 << 8
COUNTERS = {"sf_written": 0x180, "sf_dropped": 0x184, "sf_out": 0x18C, "lock_lost": 0x194, "seg_erased": 0x1B0,
            "c_sat": 0x1C0, "skew_sat": 0x1C4}


def load(name, lanes):
    path = Path(name)
    if not path.suffix:
        path = channel.CASE_DIR / f"{name}.json"
    values = json.loads(path.read_text())
    plan = values.pop("modes", {})
    values.setdefault("name", path.stem)
    values["lanes"] = lanes
    return channel.Case(**values), plan


def register_fields(fields):
    """Commit fields in register terms: fmt by name, P by length and S by length are accepted."""
    fields = dict(fields)
    if isinstance(fields.get("fmt"), str):
        fields["fmt"] = tx.format_code(fields["fmt"])
    if "p" in fields:
        fields["p_sel"] = {32: 0, 64: 1, 128: 2}[fields.pop("p")]
    if "s" in fields:
        fields["s_half"] = int(fields.pop("s") != S_MAX)
    return fields


def frame_configs(case, before, after, at):
    """The transmitter follows format, S, P and SEED of the configuration in force from superframe at on."""
    configs = []
    for index in range(case.superframes):
        cfg = after if index >= at else before
        configs.append(tx.FrameConfig(cfg.fmt, case.lanes, cfg.s(S_MAX), cfg.p, cfg.seed))
    return configs


def widen(bits, width):
    pad = width - bits.shape[-1]
    return np.concatenate([bits, np.zeros(bits.shape[:-1] + (pad,), bits.dtype)], axis=-1) if pad > 0 else bits


def transmit(case, configs, plan):
    """Like channel.run with format, S and P set per superframe and an optional change of the imbalance.

    Each superframe is sent on the input grid of its own format, and the noise is set from the energy of that
    format, so Es/N0 stays the case's SNR across a format change."""
    rng = np.random.default_rng(case.data_seed)
    frames = [tx.superframe(config, rng) for config in configs]
    body, bits, pilot = tx.concatenate(frames)
    width = bits.shape[-1]
    sizes = np.array([config.symbols for config in configs])
    starts = case.stream_offset + np.concatenate([[0], np.cumsum(sizes)[:-1]])

    lead, lead_bits = tx.data_symbols(configs[0].fmt, case.stream_offset, rng)
    total = case.stream_offset + body.shape[1]
    tail_count = (-total) % case.lanes
    tail, tail_bits = tx.data_symbols(configs[-1].fmt, tail_count, rng)
    symbols = np.concatenate([lead, body, tail], axis=1)
    bits = np.concatenate([widen(lead_bits, width), bits, widen(tail_bits, width)], axis=1)
    pilot = np.concatenate([np.zeros(case.stream_offset, bool), pilot, np.zeros(tail_count, bool)])
    fmt = np.concatenate([np.full(case.stream_offset, configs[0].fmt)]
                         + [np.full(config.symbols, config.fmt) for config in configs]
                         + [np.full(tail_count, configs[-1].fmt)])
    count = symbols.shape[1]

    grid = 2.0 ** np.array(tx.GRID_SHIFT)[fmt]
    energy = np.array([tx.symbol_energy(code) for code in range(3)])[fmt]
    placed = symbols * grid

    # imbalance and skew, with a second imbalance from a superframe boundary on
    gains = channel.per_pol(case.gain_imbalance)
    phases = channel.per_pol(case.phase_imbalance_deg)
    skews = channel.per_pol(case.skew)
    matrices = np.stack([channel.imbalance_matrix(gains[pol], phases[pol]) for pol in range(2)])
    skewed = np.stack([channel.apply_skew(placed[pol], skews[pol]) for pol in range(2)])
    shaped = np.stack([channel.apply_matrix(matrices[pol], skewed[pol]) for pol in range(2)])
    if "imbalance_from" in plan:
        change = int(starts[plan["imbalance_from"]])
        later_gains = channel.per_pol(plan.get("gain_imbalance", 0.0))
        later_phases = channel.per_pol(plan.get("phase_imbalance_deg", 0.0))
        later = np.stack([channel.imbalance_matrix(later_gains[pol], later_phases[pol]) for pol in range(2)])
        for pol in range(2):
            shaped[pol, change:] = channel.apply_matrix(later[pol], skewed[pol, change:])

    theta, carrier = channel.carrier_phase(case, count, np.random.default_rng(case.phase_seed))
    analog = shaped * np.exp(1j * theta)
    if case.snr_db is not None:
        noise_rng = np.random.default_rng(case.noise_seed)
        sigma = np.sqrt(energy / 10 ** (case.snr_db / 10) / 2) * grid
        analog = analog + sigma * (noise_rng.standard_normal((2, count)) + 1j * noise_rng.standard_normal((2, count)))

    # loss of signal, the equalizer then delivers zeros
    if "silence_from" in plan:
        first = int(starts[int(plan["silence_from"])] + (plan["silence_from"] % 1) * sizes[int(plan["silence_from"])])
        analog[:, first:first + int(plan["silence_symbols"])] = 0

    # a gain ahead of the change scales signal and noise alike, as a wrong level from the equalizer would
    if "channel_gain" in plan:
        analog[:, :int(starts[plan.get("imbalance_from", len(starts) - 1)])] *= plan["channel_gain"]

    limit = 2 ** (channel.IQ_W - 1)
    iq = np.clip(np.floor(np.stack([analog.real, analog.imag], axis=-1) + 0.5), -limit, limit - 1).astype(np.int64)
    beats = iq.reshape(2, count // case.lanes, case.lanes, 2).transpose(1, 0, 2, 3)

    # idle cycles before the beat that holds a superframe start and before the one after it
    for index in plan.get("gaps_at", []):
        beat = int(starts[index]) // case.lanes
        case.directed_gaps = list(case.directed_gaps) + [[beat, 9], [beat + 1, 9]]
    valid = channel.gap_pattern(case, beats.shape[0], starts)
    received = channel.Received(case, frames, symbols, bits, pilot, case.stream_offset, theta, carrier, matrices,
                                analog, iq, beats, valid)
    return received, starts


class Tally:
    """Saturation pulses of the IQ estimator and the skew equalizer, counted as the monitor counts them."""

    def __init__(self):
        self.c_sat = 0
        self.skew_sat = 0

    def watch(self, back):
        pll = back.pll
        skew = back.skew
        begin_block = pll.begin_block
        apply_due = skew.apply_due

        def counted_begin_block(index, cfg):
            ready = pll.steps[0]
            before = pll.c.copy()
            begin_block(index, cfg)
            if ready is None or (cfg.iq_load and index in (0, 1)):
                return
            for pol in range(2):
                if cfg.iq_freeze[pol] or ready[pol] is None:
                    continue
                raw = before[pol] + ready[pol]
                self.c_sat += int(np.any(raw != sat(raw, C_W)))

        def counted_apply_due():
            acc = skew.acc.copy()
            for issued, update in skew.pending:
                if issued > skew.issued - DELAY:
                    break
                raw = acc + update
                acc = sat(raw, ACC_W)
                self.skew_sat += int(np.sum(np.any(raw != acc, axis=(1, 2))))
            apply_due()

        pll.begin_block = counted_begin_block
        skew.apply_due = counted_apply_due


def simulate(case, received, starts, before, after, at, lanes, later=None, later_at=None):
    """Runs the model with the commit, and a second one when given, and keeps its final state for the register
    readback."""
    valid = received.valid
    cycles = np.flatnonzero(valid)
    writes = regs.config_writes(before)
    events = {}
    commits = []
    if after is not before:
        late = regs.config_writes(after)
        events["late_regs_from"] = len(writes)
        writes = writes + late
        previous = at - 1
        middle = int(starts[previous]) // lanes + before.s(S_MAX) // 2
        cycle = int(cycles[middle])
        events["late_regs_cycle"] = cycle
        commits.append((int(np.searchsorted(cycles, cycle + 2 * len(late))), after))
    if later is not None:
        second = regs.config_writes(later)
        events["second_regs_from"] = len(writes)
        writes = writes + second
        middle = int(starts[later_at - 1]) // lanes + after.s(S_MAX) // 2
        cycle = int(cycles[middle])
        events["second_regs_cycle"] = cycle
        commits.append((int(np.searchsorted(cycles, cycle + 2 * len(second))), later))

    backs = []
    tally = Tally()
    original = top.Back

    class Recorded(original):
        def __init__(self, count):
            super().__init__(count)
            tally.watch(self)
            backs.append(self)

        def run(self, frame):
            out = super().run(frame)
            out["cfg"] = frame["cfg"]
            return out

    top.Back = Recorded
    try:
        result = top.run(received.beats, valid, before, lanes, S_MAX, commits)
    finally:
        top.Back = original
    return writes, result, backs[0], tally, events


def lock_changes(records):
    gained = lost = 0
    state = None
    for record in records:
        if record["state"] == LOCK and state != LOCK:
            gained += 1
        if state == LOCK and record["state"] != LOCK:
            lost += 1
        state = record["state"]
    return gained, lost


def readback(result, back, tally):
    """Register reads after the stream: counters after one SNAPSHOT, C and the skew taps, saturation status."""
    # the update of the last beat but six is applied when the last beat issues, the last six stay pending
    back.skew.apply_due()
    accepted = [frame for frame in result.superframes if frame.get("accepted", True)]
    counts = {
        "sf_written": sum(1 for frame in accepted if not frame["abandoned"]),
        "sf_dropped": len(result.superframes) - len(accepted),
        "sf_out": len(result.frames),
        "lock_lost": lock_changes(result.records)[1],
        "seg_erased": sum(frame["seg_erased"] for frame in result.frames),
        "c_sat": tally.c_sat,
        "skew_sat": tally.skew_sat,
    }
    operations = [("w", SNAPSHOT, 1, 0)]
    operations += [("r", COUNTERS[name], value, 0xFFFF_FFFF) for name, value in counts.items()]
    c = back.pll.c & 0xFFFF
    for pol in range(2):
        operations.append(("r", C_READ + 8 * pol, int(c[pol, 0] | (c[pol, 1] << 16)), 0xFFFF_FFFF))
        operations.append(("r", C_READ + 8 * pol + 4, int(c[pol, 2] | (c[pol, 3] << 16)), 0xFFFF_FFFF))
    taps = (back.skew.acc >> 8).tolist()
    for address, value in regs.tap_writes(taps):
        operations.append(("r", address - 0x080 + TAP_READ, value, 0x0FFF_0FFF))
    status = (IRQ_C_SAT if tally.c_sat else 0) | (IRQ_SKEW_SAT if tally.skew_sat else 0)
    operations.append(("r", IRQ_STATUS, status, IRQ_C_SAT | IRQ_SKEW_SAT))
    return operations, counts


def loaded(cfg):
    """C_READ and TAP_READ words that a frozen estimator shows after the loads of this commit."""
    writes = dict(regs.config_writes(cfg))
    words = []
    if cfg.iq_load:
        words += [(C_READ + offset, writes[0x030 + offset], 0xFFFF_FFFF) for offset in range(0, 16, 4)]
    if cfg.skew_load:
        words += [(TAP_READ + offset, writes[0x080 + offset], 0x0FFF_0FFF) for offset in range(0, 56, 4)]
    return words


def build(name, out, lanes):
    case, plan = load(name, lanes)
    before = regs.config_from_case(case, S_MAX)
    at = int(plan.get("at", case.superframes))
    after = regs.with_fields(before, register_fields(plan["commit"])) if "commit" in plan else before
    later = None
    if "second_commit" in plan:
        later = regs.with_fields(after.copy(iq_load=0, skew_load=0), register_fields(plan["second_commit"]))
    configs = frame_configs(case, before, after, int(plan.get("transmitter_at", at)))
    received, starts = transmit(case, configs, plan)
    writes, result, back, tally, events = simulate(case, received, starts, before, after, at, lanes, later,
                                                   plan.get("second_at"))
    frames = result.frames

    # the vector writer takes the widest format so that every label bit is written
    widest = before.copy(fmt=max(frame["cfg"].fmt for frame in frames)) if frames else before
    meta = make_vectors.write(out, case, received, widest, writes, frames, events, lanes)

    # a slot counts when the transmitter sent data there and the block framed it as data
    symbols = directed.slot_symbols(frames, lanes)
    framed_pilot = np.concatenate([frame["pilot"].reshape(frame["s"], lanes) for frame in frames]) \
        if frames else np.zeros((0, lanes), bool)
    data_rows = ~received.pilot[symbols] & ~framed_pilot
    make_vectors.write_rows(Path(out) / "tx_mask.hex",
                            make_vectors.hex_rows(np.concatenate([data_rows, data_rows], axis=1).astype(np.int64), 1))

    # output superframes with their layout and the transmitted superframe they carry
    with open(Path(out) / "frames.txt", "w") as handle:
        for frame in frames:
            index = int(np.searchsorted(starts, frame["stream_symbol"], side="right")) - 1
            handle.write(f"{frame['s']} {frame['cfg'].p} {frame['cfg'].m} {index}\n")

    operations, counts = readback(result, back, tally)
    with open(Path(out) / "readback.txt", "w") as handle:
        handle.writelines(f"{kind} {address:03x} {value & 0xFFFF_FFFF:08x} {mask:08x}\n"
                          for kind, address, value, mask in operations)
        # drops that the interface chapter gives for one commit at full rate
        spec_dropped = int(after.s_half != before.s_half or after.bps_m != before.bps_m) + int(after.s_half > before.s_half)
        handle.write(f"r {COUNTERS['sf_dropped']:03x} {spec_dropped:08x} ffffffff\n")
        for name in plan.get("expect_saturation", []):
            handle.write(f"m {COUNTERS[name]:03x} 00000001 ffffffff\n")
        # a load with a freeze in the same commit must leave the programmed values, whatever the model did
        if plan.get("expect_loaded"):
            # a request still carried when a later commit is applied loads the values of that commit
            final = after if later is None else later.copy(iq_load=after.iq_load | later.iq_load,
                                                           skew_load=after.skew_load | later.skew_load)
            handle.writelines(f"r {address:03x} {value:08x} {mask:08x}\n" for address, value, mask in loaded(final))

    keys = {"clean_superframe": int(plan.get("clean_from", plan.get("imbalance_from", at)))}
    if "watch_period" in plan:
        keys["watch_period"] = int(plan["watch_period"])
    keys.update({f"model_{name}": value for name, value in counts.items()})
    meta.update(keys)
    make_vectors.write_meta(out, meta)
    return meta


def main(argv=None):
    make_vectors.case_command(build, argv)


if __name__ == "__main__":
    main()

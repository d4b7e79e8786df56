import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import directed  # noqa: E402
from bitacc import regs, slip, xpose_out  # noqa: E402

LANES = 8


def outcome(name):
    """Unerased data slots in the wrong quarter, and segments judged as the directed testbench judges them."""
    case, events = directed.load(name, LANES)
    received = directed.transmit(case, events)
    cfg = regs.config_from_case(case, directed.S_MAX)
    _, frames, _, _ = directed.simulate(case, received, cfg, LANES)
    m = cfg.m
    quarter_wrong = 0
    wrong_segments = []
    erased = 0
    for index, frame in enumerate(frames):
        s = frame["s"]
        symbols = frame["stream_symbol"] + np.arange(s * LANES)
        llr = frame["llr"].reshape(2, s * LANES, -1)[..., :2 * m]
        sent = received.bits[:, symbols, :2 * m].astype(bool)
        wrong_bits = (llr < 0) != sent
        data = ~received.pilot[symbols] & ~frame["pilot"]
        kept = data[None] & ~frame["erase"].reshape(2, s * LANES).astype(bool)
        erased += int((data[None] & ~kept).sum())

        # the first bit of each component is its sign
        quarter = wrong_bits[..., 0] | wrong_bits[..., m]
        quarter_wrong += int((quarter & kept).sum())
        for pol in range(2):
            for lane in range(LANES):
                for segment in range(s // cfg.p):
                    span = slice(lane * s + segment * cfg.p, lane * s + (segment + 1) * cfg.p)
                    bits = int(kept[pol, span].sum()) * 2 * m
                    errors = int(wrong_bits[pol, span][kept[pol, span]].sum())
                    if bits >= 16 and 4 * errors > bits:
                        wrong_segments.append((index, pol, lane, segment))
    return dict(frames=len(frames), erased=erased, quarter_wrong=quarter_wrong, wrong_segments=wrong_segments)


@pytest.mark.parametrize("name", ["top_dir_deletion_qpsk", "top_dir_phase_step_16qam", "top_dir_slip_pilot_16qam",
                                  "top_dir_step_pull_64qam", "top_dir_step_end_pull_64qam"])
def test_no_wrong_segment_leaves_unerased(name):
    result = outcome(name)
    assert result["frames"] >= 3
    assert result["wrong_segments"] == []


def test_chance_turns_after_a_qpsk_shift_are_erased_before_an_unclean_lane(monkeypatch):
    assert outcome("top_dir_shift_turn_qpsk")["wrong_segments"] == []

    # the shift also makes the miss count erase the superframe, so the turn rule is judged without it
    monkeypatch.setattr(xpose_out, "miss_limit", lambda lanes: lanes + 1)
    assert outcome("top_dir_shift_turn_qpsk")["wrong_segments"] == []

    # the erasure of shifted lanes erases the turned segments as well
    readout = xpose_out.readout

    def without_foreign(*args, **kwargs):
        kwargs.pop("foreign", None)
        return readout(*args, **kwargs)

    monkeypatch.setattr(xpose_out, "turns_before_unclean", lambda turn, erase: np.zeros(np.shape(turn), bool))
    assert outcome("top_dir_shift_turn_qpsk")["wrong_segments"] == []

    # the case holds its event only while the turned segments leave without any of these rules. The head of
    # sub-block 2 reads shifted data and starts its phase after pilot 0, so the end check of sub-block 1 erases
    # segments 6 and 7 as well.
    monkeypatch.setattr(xpose_out, "readout", without_foreign)
    assert outcome("top_dir_shift_turn_qpsk")["wrong_segments"] == [(2, 0, 1, segment) for segment in range(3, 6)]
    end_check = slip.end_check
    monkeypatch.setattr(slip, "end_check", lambda *args: np.zeros(np.shape(end_check(*args)), bool))
    assert outcome("top_dir_shift_turn_qpsk")["wrong_segments"] == [(2, 0, 1, segment) for segment in range(3, 8)]


# a step at symbol 100 of a sub-block, segment 1, with segment 0 as its guard segment
@pytest.mark.parametrize("name, step, erased_to_end", [
    ("top_dir_phase_step_16qam", 10528, False),
    ("top_dir_slip_last_lane_16qam", 12576, True),
    ("top_dir_slip_unclean_next_16qam", 10528, True),
])
def test_a_step_without_a_clean_next_lane_is_erased_to_the_end_of_its_sub_block(name, step, erased_to_end):
    case, events = directed.load(name, LANES)
    received = directed.transmit(case, events)
    cfg = regs.config_from_case(case, directed.S_MAX)
    _, frames, _, _ = directed.simulate(case, received, cfg, LANES)
    frame = next(frame for frame in frames
                 if frame["stream_symbol"] <= step < frame["stream_symbol"] + frame["s"] * LANES)
    s = frame["s"]
    sub_block = (step - frame["stream_symbol"]) // s
    erase = frame["erase"].reshape(2, LANES, s)[:, sub_block].astype(bool)
    assert erase[:, :2 * cfg.p].all()
    later = erase[:, 3 * cfg.p:]
    assert later.all() if erased_to_end else not later.any()


def test_step_at_head_pilot_1_of_the_sof_head_leaves_its_pilot_0_erased(monkeypatch):
    # +pi/2 from head pilot 1 of sub-block 0, so the lane starts in the new phase and pilot 0 leaves a quarter off
    name, start = "top_dir_head_step_sof_64qam", 6844
    case, events = directed.load(name, LANES)
    received = directed.transmit(case, events)
    cfg = regs.config_from_case(case, directed.S_MAX)
    _, frames, _, _ = directed.simulate(case, received, cfg, LANES)
    frame = next(frame for frame in frames if frame["stream_symbol"] == start)
    erase = frame["erase"].reshape(2, LANES, frame["s"]).astype(bool)
    assert erase[:, 0, :3].all()
    assert not erase[:, :, 3:].any()
    assert outcome(name)["wrong_segments"] == []

    # without the carried end check pilot 0 enters the noise estimate, which shrinks the LLRs of the next superframe
    readout = xpose_out.readout

    def without_previous_end(*args, **kwargs):
        kwargs.pop("previous_end", None)
        return readout(*args, **kwargs)

    monkeypatch.setattr(xpose_out, "readout", without_previous_end)
    wrong = outcome(name)["wrong_segments"]
    assert wrong and {index for index, _, _, _ in wrong} == {3}


def test_deletion_leaves_no_slot_in_the_wrong_quarter():
    assert outcome("top_dir_deletion_qpsk")["quarter_wrong"] == 0


@pytest.mark.parametrize("name, step", [("top_dir_phase_step_16qam", 10528), ("top_dir_slip_pilot_16qam", 11579)])
def test_slots_after_a_step_are_erased_up_to_the_next_pilot(name, step):
    case, events = directed.load(name, LANES)
    received = directed.transmit(case, events)
    cfg = regs.config_from_case(case, directed.S_MAX)
    _, frames, _, _ = directed.simulate(case, received, cfg, LANES)
    following = directed.next_pilot(case, step)
    checked = 0
    for frame in frames:
        symbols = frame["stream_symbol"] + np.arange(frame["s"] * LANES)
        inside = (symbols >= step) & (symbols < following) & ~frame["pilot"]
        erase = frame["erase"].reshape(2, -1)
        assert erase[:, inside].all()
        checked += int(inside.sum())
    assert checked == following - step - 1 or checked == following - step


def stepped_case(position, angle, fmt, snr_db):
    """The phase step case with one step at another position and format."""
    case, events = directed.load("top_dir_phase_step_16qam", LANES)
    case.phase_steps = [[position, angle]]
    case.fmt = fmt
    case.snr_db = snr_db
    return case, events


# steps after the last in-body pilot (448) of sub-block 3 and of sub-block 7, the last of its superframe
@pytest.mark.parametrize("position, angle, fmt, snr_db", [
    (10882, np.pi / 2, "16qam", 18.0),
    (12936, -np.pi / 2, "16qam", 18.0),
    (10882, np.pi / 2, "qpsk", 12.0),
    (12936, -np.pi / 2, "qpsk", 12.0),
])
def test_slip_after_the_last_pilot_is_erased_to_the_end_of_the_sub_block(position, angle, fmt, snr_db):
    case, events = stepped_case(position, angle, fmt, snr_db)
    received = directed.transmit(case, events)
    cfg = regs.config_from_case(case, directed.S_MAX)
    _, frames, _, _ = directed.simulate(case, received, cfg, LANES)
    n = (position - case.stream_offset) % case.s
    end = position - n + case.s
    checked = 0
    for frame in frames:
        symbols = frame["stream_symbol"] + np.arange(frame["s"] * LANES)
        inside = (symbols >= position) & (symbols < end)
        assert frame["erase"].reshape(2, -1)[:, inside].all()
        checked += int(inside.sum())
    assert checked == end - position


@pytest.mark.parametrize("name, snr_db", [("top_dir_accept_qpsk", 10.43), ("top_accept_16qam", 17.17),
                                          ("top_dir_accept_64qam", 25.58)])
def test_no_false_end_check(name, snr_db, monkeypatch):
    """An end check that fails where the last symbol of the sub-block leaves in the right quadrant is false. The
    checks are recorded but erase nothing, so that the quadrant can be read from the LLRs."""
    from bitacc import slip
    check = slip.end_check
    failed = []

    def record(*args):
        fail = check(*args)
        failed.append(fail.copy())
        return np.zeros_like(fail)

    monkeypatch.setattr(slip, "end_check", record)
    case, events = directed.load(name, LANES)
    case.snr_db = snr_db
    case.superframes = 8
    received = directed.transmit(case, events)
    cfg = regs.config_from_case(case, directed.S_MAX)
    _, frames, _, _ = directed.simulate(case, received, cfg, LANES)
    m = cfg.m
    checked = 0
    for frame, fail in zip(frames, failed[-len(frames):]):
        if frame["first_after_lock"]:
            continue
        s = frame["s"]
        symbols = frame["stream_symbol"] + np.arange(s * LANES)
        llr = frame["llr"].reshape(2, LANES, s, -1)[..., :2 * m]
        sent = received.bits[:, symbols, :2 * m].astype(bool).reshape(2, LANES, s, 2 * m)
        wrong = (llr < 0) != sent
        quarter = wrong[..., -1, 0] | wrong[..., -1, m]
        erased = frame["erase"].reshape(2, LANES, s)[..., -1].astype(bool)
        false = fail & ~quarter & ~erased
        assert not false.any(), (name, np.argwhere(false))
        checked += int((~erased).sum())
    assert checked >= 64


def moved_kept(name):
    """Moved data slots of a directed case, and those that leave without erasure."""
    case, events = directed.load(name, LANES)
    received = directed.transmit(case, events)
    cfg = regs.config_from_case(case, directed.S_MAX)
    _, frames, _, _ = directed.simulate(case, received, cfg, LANES)
    rows = directed.moved_rows(case, events, received, frames, LANES)
    left = sum(count for _, _, count, _ in directed.moved_unerased(frames, rows, LANES))
    return 2 * int(rows.sum()), left


def test_moved_symbols_after_a_qpsk_shift_leave_erased(monkeypatch):
    moved, kept = moved_kept("top_dir_shift_moved_rule_qpsk")
    assert moved > 0 and kept == 0

    # the case holds its event only while the moved symbols leave without the shifted lanes and the longer tail
    readout = xpose_out.readout

    def without_foreign(*args, **kwargs):
        kwargs.pop("foreign", None)
        return readout(*args, **kwargs)

    monkeypatch.setattr(xpose_out, "readout", without_foreign)
    monkeypatch.setattr(xpose_out, "TAIL_HEADS", 1)
    assert moved_kept("top_dir_shift_moved_rule_qpsk")[1] > 0


@pytest.mark.parametrize("qam", [False, True])
def test_lock_flags_in_every_segment_before_the_last_keep_the_qpsk_foreign_flag_down(qam):
    foreign = np.array([[True, True, True, True, False]])
    lock = np.zeros((1, 5, 4), dtype=bool)
    lock[0, 1, :3] = True
    lock[0, 2, :] = True
    lock[0, 3, :2] = True
    lock[0, 3, 3] = True
    lock[0, 4, :] = True
    # the first segments alone are what a shifted lane shows, and the flag of the last segment comes too late
    expected = [True, qam, qam, True, False]
    assert slip.foreign_tracking(foreign, lock, qam).tolist() == [expected]


def test_lanes_pulling_in_after_a_relock_keep_their_data(monkeypatch):
    # draw 11203: after the relock the lanes pull in and fail their pilots, and without the rule their foreign
    # flags erase a whole superframe that tracks
    report = directed.recovery_report("top_dir_stress_pull_qpsk", LANES)
    assert report["wrong"] == []
    assert report["data_after"] is not None and report["data_after"] < report["limit"]

    monkeypatch.setattr(slip, "foreign_tracking", lambda foreign, lock, qam: np.array(foreign, dtype=bool))
    report = directed.recovery_report("top_dir_stress_pull_qpsk", LANES)
    assert report["data_after"] is not None and report["data_after"] >= report["limit"]


def test_noise_fill_replaces_only_its_stretch_with_rounded_noise():
    case, events = directed.load("top_dir_silence_n8_qpsk", 8)
    clean = directed.transmit(case, dict(events, silences=[]))
    filled = directed.transmit(case, dict(events, silences=[], noise_fills=[[6144, 2048, 10, 1]]))
    noise = filled.iq[:, 6144:8192]
    assert abs(noise.std() - 10) < 0.3
    assert abs(noise.mean()) < 0.3
    assert np.array_equal(filled.iq[:, :6144], clean.iq[:, :6144])
    assert np.array_equal(filled.iq[:, 8192:], clean.iq[:, 8192:])

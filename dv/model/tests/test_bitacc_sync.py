import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import directed  # noqa: E402
import false_lock  # noqa: E402
from bitacc import foe, fsync, regs, top  # noqa: E402
from bitacc.fixed import Config  # noqa: E402
from test_bitacc_foe import acquisition_reference  # noqa: E402
from test_bitacc_front import clean_stream, rotate  # noqa: E402

LANES = 8
S = 256


def silence_heads(beats, offset, sub_blocks):
    """Zeroes the four head pilots of the given stream sub-blocks, so their checks miss."""
    symbols = np.moveaxis(beats, 0, 1).reshape(2, -1, 2).copy()
    for k in sub_blocks:
        symbols[:, offset + k * S:offset + k * S + 4] = 0
    return np.moveaxis(symbols.reshape(2, -1, LANES, 2), 0, 1)


def lock_run(pattern, superframes=5):
    """Locks on a clean stream, then applies a miss pattern (1 = miss) to the heads from sub-block 8 on."""
    rng = np.random.default_rng(21)
    cfg = Config(fmt=1, s_half=1, p_sel=1, seed=0x1357)
    offset = LANES * 20 + 3
    beats = clean_stream(cfg, LANES, S, offset, superframes, rng)
    beats = silence_heads(beats, offset, [8 + index for index, miss in enumerate(pattern) if miss])
    records = fsync.run(beats, cfg, LANES, 512)
    lost = [record for record in records if record["state"] == fsync.HUNT and record["u"] > 0]
    heads = [record for record in records if record["sb_first"] and record["start"] >= offset + 8 * S]
    return records, lost, heads, offset


def test_reset_values():
    cfg = Config()
    assert (cfg.sync_k, cfg.sync_l, cfg.hunt_thr, cfg.check_thr) == (4, 8, 104, 96)
    assert dict(regs.config_writes(cfg))[0x018] == 0x60_68_84


def test_lock_needs_k_matches_inside_the_hunted_superframe():
    records, _, _, offset = lock_run([])
    sof = [record for record in records if record["sof"]]
    assert sof[0]["first_after_lock"] and sof[0]["start"] == offset + LANES * S


def verify_run(sub_blocks, superframes=5):
    """A clean stream whose hunted superframe starts at sub-block 0, with the heads of the given sub-blocks zeroed."""
    rng = np.random.default_rng(23)
    cfg = Config(fmt=1, s_half=1, p_sel=1, seed=0x1357)
    offset = LANES * 20 + 3
    beats = silence_heads(clean_stream(cfg, LANES, S, offset, superframes, rng), offset, sub_blocks)
    return fsync.run(beats, cfg, LANES, 512), offset


def test_one_miss_in_verify_starts_the_next_superframe():
    records, offset = verify_run([5])
    sof = [record for record in records if record["sof"]]
    assert sof[0]["start"] == offset + LANES * S and sof[0]["first_after_lock"]
    assert sof[0]["state"] == fsync.VERIFY
    assert not any(record["abandon"] for record in records)
    # K + 1 consecutive matches after the miss at head 5: heads 6 to 10, the last acting with beat 10 B + 8 - S
    gained = next(record for record in records if record["state"] == fsync.LOCK)
    assert gained["beat"] == 10 * 32 + 8 - S
    assert not sof[1]["first_after_lock"] and sof[1]["start"] == offset + 2 * LANES * S


def test_second_miss_in_verify_abandons_the_started_superframe():
    records, offset = verify_run([5, 9])
    started = next(index for index, record in enumerate(records) if record["sof"])
    assert records[started]["state"] == fsync.VERIFY
    abandon = next(index for index, record in enumerate(records) if record["abandon"])
    assert abandon > started and records[abandon]["state"] == fsync.HUNT
    assert not any(record["state"] == fsync.LOCK for record in records[:abandon])
    assert any(record["state"] == fsync.LOCK for record in records[abandon:])


def test_hit_on_the_verifying_framing_does_not_restart_it():
    # a miss at head 7 puts the lock at head 12, after the hunt has passed the next start of the same framing
    records, offset = verify_run([7])
    assert sum(record["hit"] for record in records) == 1
    assert not any(record["abandon"] for record in records)
    gained = next(record for record in records if record["state"] == fsync.LOCK)
    assert gained["beat"] == 12 * 32 + 8 - S


def test_a_miss_at_k_of_eight_drops_the_framing():
    rng = np.random.default_rng(23)
    cfg = Config(fmt=1, s_half=1, p_sel=1, seed=0x1357, sync_k=8)
    offset = LANES * 20 + 3
    beats = silence_heads(clean_stream(cfg, LANES, S, offset, 5, rng), offset, [5])
    records = fsync.run(beats, cfg, LANES, 512)
    hit = next(index for index, record in enumerate(records) if record["state"] == fsync.VERIFY)
    drop = next(index for index in range(hit, len(records)) if records[index]["state"] == fsync.HUNT)
    assert not any(record["sof"] for record in records[:drop])


def test_commit_waits_for_the_end_of_a_superframe_started_in_verify():
    # a CHECK_THR that no head passes would drop the framing if it applied before the next superframe start
    rng = np.random.default_rng(23)
    cfg = Config(fmt=1, s_half=1, p_sel=1, seed=0x1357)
    offset = LANES * 20 + 3
    beats = silence_heads(clean_stream(cfg, LANES, S, offset, 5, rng), offset, [5])
    start = (offset + LANES * S) // LANES
    records = fsync.run(beats, cfg, LANES, 512, commits=[(start + 3, cfg.copy(check_thr=255))])
    sof = [index for index, record in enumerate(records) if record["sof"]]
    assert records[sof[0]]["state"] == fsync.VERIFY
    assert not any(record["abandon"] for record in records[:sof[1]])
    assert records[sof[1]]["state"] == fsync.LOCK and records[sof[1]]["cfg"].check_thr == 255


def test_two_misses_before_the_boundary_drop_without_a_start():
    records, _ = verify_run([4, 6])
    first_sof = next(index for index, record in enumerate(records) if record["sof"])
    assert records[first_sof]["state"] == fsync.LOCK
    assert not any(record["abandon"] for record in records)


def test_match_takes_back_one_miss():
    # miss, miss, match and seven misses drop the lock at the tenth head, eight in a row are not needed
    records, _, heads, offset = lock_run([1, 1, 0, 1, 1, 1, 1, 1, 1, 1, 0, 0, 0])
    drop = next(record for record in records if record["u"] > heads[0]["u"] and record["state"] == fsync.HUNT)
    assert drop["u"] == heads[9]["u"] + fsync.CHECK_DELAY


def test_l_consecutive_misses_drop_the_lock():
    records, _, heads, _ = lock_run([1] * 8 + [0] * 4)
    drop = next(record for record in records if record["u"] > heads[0]["u"] and record["state"] == fsync.HUNT)
    assert drop["u"] == heads[7]["u"] + fsync.CHECK_DELAY


def test_interleaved_matches_below_l_keep_the_lock():
    # the count peaks at 7: 1 2 1 2 3 2 3 4 5 6 7 6 5 4
    records, _, heads, _ = lock_run([1, 1, 0, 1, 1, 0, 1, 1, 1, 1, 1, 0, 0, 0, 0, 0])
    assert all(record["state"] == fsync.LOCK for record in records if record["u"] > heads[0]["u"])


def test_first_superframe_after_lock_is_erased():
    rng = np.random.default_rng(5)
    cfg = Config(fmt=1, s_half=1, p_sel=1, seed=0x1357)
    offset = LANES * 20 + 3
    beats = clean_stream(cfg, LANES, S, offset, 4, rng)
    result = top.run(beats, np.ones(beats.shape[0], dtype=bool), cfg, LANES, 512)
    first, second = result.frames[0], result.frames[1]
    assert first["erase"].all() and not first["llr"].any()
    assert not second["erase"].any() and second["llr"].any()


def acquisition_run(cfg, s, word, superframes, seed):
    """A clean stream turning by a fixed frequency word, through fsync and foe.

    Returns the records, the heads from the hit to the close beat of the first superframe after lock, the word
    that an independent sum of those heads gives, and the record index of every sof."""
    rng = np.random.default_rng(seed)
    beats = rotate(clean_stream(cfg, LANES, s, LANES * 7, superframes, rng), word)
    records = fsync.run(beats, cfg, LANES, 512)
    foe.run(records, np.moveaxis(beats, 0, 1).reshape(2, -1, 2), LANES, 512)

    hit = next(index for index, record in enumerate(records) if record["hit"])
    sof = [index for index, record in enumerate(records) if record["sof"]]
    close = next(index for index in range(sof[0], len(records)) if records[index]["beat"] == s - 48)
    symbols = np.moveaxis(beats, 0, 1).reshape(2, -1, 2)
    expected, heads, coarse, far_sum, widest = acquisition_reference(records, symbols, LANES, cfg.p, hit, close)
    return records, heads, (coarse, far_sum, widest), expected, sof


def test_acquisition_spans_the_first_superframe_after_lock():
    cfg = Config(fmt=1, s_half=0, p_sel=1, seed=0x1357)
    records, heads, _, expected, sof = acquisition_run(cfg, 512, 3000, 4, 4)
    assert records[sof[1]]["freq"] == expected
    assert heads == 12


def test_false_lock_bound_holds_where_events_count():
    rng = np.random.default_rng(3)
    data = false_lock.measure_head(rng, 10.43, 200_000, (64, 96), "data")
    for thr in (64, 96):
        measured = data[thr] / 200_000
        bound = false_lock.tail_gauss(thr, false_lock.HEAD_PRODUCTS, 12)
        assert measured <= bound and measured > 0.5 * bound
    hits, locks = false_lock.chain(rng, 10.43, 400_000, 64, 64, 2)
    assert 0 < locks / 400_000 <= false_lock.false_lock_bound(64, 64, 2, 1)
    assert false_lock.false_lock_bound(104, 96, 4, 512 * 128) < 1e-6


def to_symbols(beats):
    return np.moveaxis(beats, 0, 1).reshape(2, -1, 2)


def to_beats(symbols, lanes):
    count = symbols.shape[1] // lanes * lanes
    return np.moveaxis(symbols[:, :count].reshape(2, -1, lanes, 2), 0, 1)


def framing_jump(lanes, s, delay, seed):
    """Locks on one framing, then the transmitter restarts its framing without a commit.

    Returns the fsync records, the input beat of the jump and the stream symbol where the new framing starts."""
    rng = np.random.default_rng(seed)
    cfg = Config(fmt=1, s_half=int(s == 256), p_sel=1, seed=0x1357)
    first = lanes * 20 + 3
    jump = first + 3 * lanes * s + lanes * s // 3
    old = to_symbols(clean_stream(cfg, lanes, s, first, 10, rng))
    new = to_symbols(clean_stream(cfg, lanes, s, jump + delay, 7, rng))
    count = min(old.shape[1], new.shape[1])
    symbols = np.concatenate([old[:, :jump], new[:, jump:count]], axis=1)
    return fsync.run(to_beats(symbols, lanes), cfg, lanes, 512), cfg, jump, jump + delay


def reacquisition(records, lanes, s, jump):
    """Input beats of the change and of the first superframe with data, and the chance matches among the old heads
    that have acted by the last beat at which a switch still lets the next superframe start locked."""
    change = -(-jump // lanes)
    gained = next(index for index, record in enumerate(records)
                  if record["u"] > change and (record["switch"] or (record["state"] == fsync.LOCK
                                                                   and records[index - 1]["state"] == fsync.VERIFY)))
    data = next(record["start"] // lanes for record in records[gained:]
                if record["sof"] and not record["first_after_lock"])
    old_heads = [record for record in records[:gained]
                 if record["valid"] and record["sb_first"] and record["start"] >= jump]
    heads = (s - 9) // (s // lanes)
    chance = sum(1 for record in old_heads[:heads] if not record["sb_miss"])
    return change, data, chance, heads, records[gained]["switch"]


@pytest.mark.parametrize("lanes, s", [(8, 256), (8, 512), (128, 256)])
def test_reacquisition_after_a_framing_jump(lanes, s):
    switches = 0
    for step in range(8):
        delay = step * lanes * s // 8 + (step * 37) % lanes
        records, cfg, jump, _ = framing_jump(lanes, s, delay, 40 + step)
        change, data, chance, heads, switch = reacquisition(records, lanes, s, jump)
        switches += switch
        limit = 3 * s if heads - 2 * chance >= 3 else 4 * s
        assert data - change < limit
    assert switches > 0


def residue_delays(lanes, s, residues, count):
    """Delays of the new framing for which its start beat minus the old start beat takes each residue mod B."""
    b = s // lanes
    first = lanes * 20 + 3
    jump = first + 3 * lanes * s + lanes * s // 3
    delays = []
    for residue in residues:
        base = next(d for d in range(0, 2 * lanes * b, lanes)
                    if ((jump + d) // lanes - first // lanes) % b == residue % b)
        delays += [base + lanes * b * (step * (s // b) // count) + step % lanes for step in range(count)]
    return delays


@pytest.mark.parametrize("lanes, s", [(8, 256), (8, 512)])
def test_candidate_with_one_miss_switches_into_verify(lanes, s):
    switches_into_verify = 0
    for step in range(4):
        delay = step * lanes * s // 4 + (step * 37) % lanes
        rng = np.random.default_rng(80 + step)
        cfg = Config(fmt=1, s_half=int(s == 256), p_sel=1, seed=0x1357)
        first = lanes * 20 + 3
        jump = first + 3 * lanes * s + lanes * s // 3
        old = to_symbols(clean_stream(cfg, lanes, s, first, 10, rng))
        new = to_symbols(clean_stream(cfg, lanes, s, jump + delay, 7, rng))
        count = min(old.shape[1], new.shape[1])
        symbols = np.concatenate([old[:, :jump], new[:, jump:count]], axis=1)
        # the hunted new superframe is the first that starts at or after the jump
        start = jump + delay
        while start - s * lanes >= jump:
            start -= s * lanes
        head = start + 5 * s
        symbols[:, head:head + 4] = 0
        records = fsync.run(to_beats(symbols, lanes), cfg, lanes, 512)
        change, data, chance, heads, _ = reacquisition(records, lanes, s, jump)
        into_verify = [record for record in records if record["switch"] and record["state"] == fsync.VERIFY]
        switches_into_verify += len(into_verify)
        assert data - change < (3 * s if heads - 2 * chance >= 3 else 4 * s)
    assert switches_into_verify > 0


@pytest.mark.parametrize("lanes, s, residues, count", [(128, 256, range(2), 4), (128, 512, range(4), 3),
                                                       (8, 256, [-3], 6), (8, 512, [-3], 6)])
def test_reacquisition_for_every_offset_of_the_old_framing(lanes, s, residues, count):
    # the hit of the new framing meets a result of the old one when t0 - t_old = -3 mod B
    for index, delay in enumerate(residue_delays(lanes, s, residues, count)):
        records, cfg, jump, _ = framing_jump(lanes, s, delay, 60 + index)
        change, data, chance, heads, _ = reacquisition(records, lanes, s, jump)
        assert data - change < (3 * s if heads - 2 * chance >= 3 else 4 * s)


@pytest.mark.parametrize("seed", [0x7FFF, 0x1357, 0x2A5F])
@pytest.mark.parametrize("s, p", [(256, 128), (512, 64), (256, 32)])
def test_whole_sub_block_jump_matches_few_old_heads(seed, s, p):
    # after a jump by whole sub-blocks every old head sits on a noiseless new head of another sub-block
    states = [fsync.sub_block_state(seed, k, s, p) for k in range(LANES)]
    for shift in range(1, LANES):
        matches = 0
        for k in range(LANES):
            head = fsync.quarters(states[(k + shift) % LANES], 4)
            turns = np.exp(0.5j * np.pi * head.T) * (1 + 1j) * 6
            symbols = np.stack([turns.real, turns.imag], axis=-1).round().astype(np.int64)
            matches += fsync.head_check(symbols, 0, states[k], 96)
        assert matches <= 1


@pytest.mark.parametrize("lanes, s, beat", [(8, 256, 7 * 32 + 8), (8, 512, 7 * 64 + 8), (128, 256, 12 * 2 + 8),
                                            (128, 512, 9 * 4 + 8)])
def test_lock_is_gained_at_the_stated_beat(lanes, s, beat):
    # (h0 + K - 1) B + 8 with h0 = max(4, 3 + ceil(12 / B)) and K = 4
    rng = np.random.default_rng(8)
    cfg = Config(fmt=1, s_half=int(s == 256), p_sel=1, seed=0x1357)
    records = fsync.run(clean_stream(cfg, lanes, s, lanes * 9 + 1, 3, rng), cfg, lanes, 512)
    gained = next(record for record in records if record["state"] == fsync.LOCK)
    assert gained["beat"] == beat


def test_acquisition_with_the_largest_k_fits_the_accumulator():
    cfg = Config(fmt=1, s_half=0, p_sel=1, seed=0x1357, sync_k=15)
    records, heads, total, expected, sof = acquisition_run(cfg, 512, -2500, 6, 6)
    assert heads == 28 and heads < 4 * LANES
    assert records[sof[1]]["freq"] == expected
    coarse, far_sum, widest = total
    assert widest < 2 ** (23 + 3)
    assert max(abs(coarse.real), abs(coarse.imag)) < 2 ** (28 + 6)
    assert max(abs(far_sum.real), abs(far_sum.imag)) < 2 ** (22 + 3)


RECOVERY = ["top_dir_commit_m_16qam", "top_dir_relock_noise_16qam", "top_dir_seed_foreign_16qam",
            "top_dir_relock_16qam", "top_dir_deletion_qpsk", "top_dir_foe_minus2g_16qam", "top_dir_accept_64qam",
            "top_dir_stress_foreign_64qam", "top_dir_stress_cut_qpsk"]
REACQUIRE = ("top_dir_relock_16qam", "top_dir_relock_noise_16qam", "top_dir_seed_foreign_16qam",
             "top_dir_deletion_qpsk", "top_dir_stress_cut_qpsk")


@pytest.mark.parametrize("name", RECOVERY)
def test_directed_recovery(name):
    report = directed.recovery_report(name, LANES)
    assert report["superframes"] >= 2
    assert report["wrong"] == []
    if name in REACQUIRE:
        assert report["data_after"] is not None and report["data_after"] < report["limit"]


@pytest.mark.parametrize("seed", [4432, 12492, 17845])
def test_stress_draw_holds_the_limit_after_every_event(seed):
    # a commit of S = 256 lets a jump or a cut drawn for S = 512 end late, and the draw is lengthened until the
    # received stream holds the limit and one more superframe after it
    import recovery_stress
    run = recovery_stress.draw(seed, LANES)
    assert run["superframes"] > 16
    _, sent, _ = recovery_stress.plan_configs(run)
    beats, _, _, times, _ = recovery_stress.transmit(run, sent)
    for event, at in zip(run["events"], times):
        after = sent[min(event["superframe"] + 1, len(sent) - 1)].s(recovery_stress.S_MAX)
        assert beats.shape[0] * LANES - at >= (4 * after + 1) * LANES


def test_stress_moved_check_sees_shifted_data_slots_left_unerased(monkeypatch):
    # draw 10040 deletes 21 symbols in the fourth superframe, and the symbols after them in the old framing are moved
    import recovery_stress
    run = recovery_stress.draw(10040, LANES)
    _, sent, _ = recovery_stress.plan_configs(run)
    _, bits, _, times, _ = recovery_stress.transmit(run, sent)
    placed = recovery_stress.sent_positions(run, sent, bits.shape[1])
    at = times[0]
    assert placed[at] - placed[at - 1] == 22

    _, verdict = recovery_stress.one(10040, LANES)
    assert verdict["moved"] == []

    # without erasure every moved data slot leaves unflagged
    run_back = top.Back.run

    def unerased(self, frame):
        out = run_back(self, frame)
        out["erase"] = np.zeros_like(out["erase"])
        return out

    monkeypatch.setattr(top.Back, "run", unerased)
    _, verdict = recovery_stress.one(10040, LANES)
    assert {item[4] for item in verdict["moved"]} == {"delete"}
    assert {item[1] for item in verdict["moved"]} == {0, 1}


@pytest.mark.parametrize("name", ["top_dir128_relock_noise_16qam", "top_dir128_seed_foreign_16qam"])
def test_directed_recovery_at_128_lanes(name):
    report = directed.recovery_report(name, 128)
    assert report["superframes"] >= 2 and report["wrong"] == []
    assert report["data_after"] is not None and report["data_after"] < report["limit"]


def test_load_requests_of_two_commits_are_combined():
    rng = np.random.default_rng(9)
    cfg = Config(fmt=1, s_half=1, p_sel=1, seed=0x1357)
    offset = LANES * 20 + 3
    beats = clean_stream(cfg, LANES, S, offset, 4, rng)
    records = fsync.run(beats, cfg, LANES, 512)
    locked = next(record["u"] for record in records if record["state"] == fsync.LOCK)
    first_sof = next(record["u"] for record in records if record["sof"])
    assert locked + 2 < first_sof

    # both applied while unlocked, and one applied unlocked with the other pending at the first start
    for later in (2, locked + 1):
        commits = [(1, cfg.copy(iq_load=1)), (later, cfg.copy(skew_load=1))]
        records = fsync.run(beats, cfg, LANES, 512, commits)
        loads = [(record["cfg"].iq_load, record["cfg"].skew_load) for record in records if record["sof"]]
        assert loads[0] == (1, 1) and set(loads[1:]) == {(0, 0)}


def test_hunt_needs_every_head_above_a_tenth_of_the_four():
    rng = np.random.default_rng(31)
    cfg = Config(fmt=0, s_half=1, p_sel=1, seed=0x7FFF)
    offset = LANES * 20 + 3
    symbols = np.moveaxis(clean_stream(cfg, LANES, S, offset, 2, rng), 0, 1).reshape(2, -1, 2)

    def head_zero(level):
        weak = symbols.copy()
        weak[:, offset:offset + 4] = np.sign(weak[:, offset:offset + 4]) * level
        rough = fsync.coarse(weak)
        energy = (rough * rough).sum(axis=-1).sum(axis=0)
        heads = [sum(energy[offset + k * S + n] + energy[offset + k * S + n + 1] for n in range(3))
                 for k in range(4)]
        return bool(fsync.hunt_pass(rough, cfg, S)[offset]), heads

    # coarse pilots of 6, and head 0 at 4 (384 of 2976) or at 3 (216 of 2808), both far above the floor
    passed, heads = head_zero(64)
    assert passed and fsync.HEAD_BALANCE * min(heads) >= sum(heads)
    passed, heads = head_zero(48)
    assert not passed and min(heads) >= fsync.HEAD_FLOOR and fsync.HEAD_BALANCE * min(heads) < sum(heads)


# the last run passes a balance bound of 1/16 on one head of data, and the model runs of 1/12 kept some at 26 LSB
@pytest.mark.parametrize("fmt, p, sigma, seed", [("qpsk", 128, 10, 3), ("16qam", 64, 8, 3), ("qpsk", 128, 20, 18)])
def test_reacquisition_after_low_level_noise(fmt, p, sigma, seed):
    case, events = directed.load("top128_zero_return_16qam", 128)
    case.fmt, case.p, case.data_seed = fmt, p, seed
    events["noise_fills"] = [[start, length, sigma, seed] for start, length in events["silences"]]
    received = directed.transmit(case, events)
    records = fsync.run(received.beats, regs.config_from_case(case, 512), 128, 512)
    sofs = [record["u"] for record in records if record["sof"] and record["u"] > 1024]
    # the signal returns with beat 1024, the lock comes within that superframe and data with beat 1536
    assert sofs[:2] == [1281, 1537]

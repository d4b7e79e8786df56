import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import pll_model  # noqa: E402
import pll_stim  # noqa: E402

LANES = 8


def header(first_after_lock=0, foe_delta=0):
    return {"first_after_lock": first_after_lock, "foe_delta": foe_delta}


def stream(outdir, fmt, seed, plan, snr_db=28.0, p_len=64, w=None):
    """plan: (cfg changes, first after lock, gap, drop, word step, reset) per superframe."""
    channel = pll_stim.Channel(LANES, fmt, seed, snr_db=snr_db, w=w)
    scenario = pll_stim.Scenario(LANES)
    for changes, first_after_lock, gap, drop, word_step, *reset in plan:
        cfg = pll_stim.default_cfg(fmt)
        cfg.update(changes)
        size = pll_stim.S_MAX // (2 if cfg["s_half"] else 1)
        data, heads, foe_delta = channel.superframe(size, p_len, word_step)
        scenario.add(cfg, header(first_after_lock, foe_delta), heads, data, gap, drop, bool(reset))
    scenario.write(outdir)


def loop_delay(outdir):
    fmt = 1
    channel = pll_stim.Channel(LANES, fmt, 7, snr_db=30.0)
    scenario = pll_stim.Scenario(LANES)
    cfg = pll_stim.default_cfg(fmt)

    # lanes 0 and 1 see the same input in both superframes, so they also start from the same seed
    data, heads, _ = channel.superframe(512, 64)
    data[:, 1] = data[:, 0]
    heads[1] = heads[0]
    scenario.add(cfg, header(1), heads, data)
    data, heads, foe_delta = channel.superframe(512, 64)
    data[:, 1] = data[:, 0]
    heads[1] = heads[0]
    data[:, 1, 200:] = pll_stim.rotate(data[:, 1, 200:], np.deg2rad(20))
    scenario.add(cfg, header(0, foe_delta), heads, data)
    scenario.extra["delay_symbol"] = 200
    scenario.write(outdir)


def seed_limits(outdir):
    # FOE changes near the ends of the 18-bit range drive the seed and the trend into saturation, from the fourth
    # superframe after the lock on, where the trend is first formed
    limit = 1 << (pll_model.INTEG_W - 1)
    channel = pll_stim.Channel(LANES, 1, 51, snr_db=22.0)
    scenario = pll_stim.Scenario(LANES)
    for number, delta in enumerate((0, 0, 0, 131071, 131071, -131072, 131071, -131072, -131072, 0)):
        cfg = pll_stim.default_cfg(1, s_half=1)
        cfg["joint"] = number % 2
        data, heads, _ = channel.superframe(256, 64)
        scenario.add(cfg, header(int(number == 0), delta), heads, data)
    scenario.write(outdir)
    starts = np.array([start for start, _ in scenario.history])
    trends = np.array([trend for _, trend in scenario.history])
    for name, values in (("seed", starts), ("trend", trends)):
        if not ((values == limit - 1).any() and (values == -limit).any()):
            raise SystemExit(f"seed_limits: the {name} does not reach both limits")


def trend_gap(outdir):
    # the superframe after a lock starts from its correction and is followed by a drop, so the next one in the lanes
    # is the second and takes out that correction as well, then a drop or a change of S holds the trend, halved or
    # doubled with S, and the next pair forms it
    limit = 1 << (pll_model.INTEG_W - 1)
    channel = pll_stim.Channel(LANES, 1, 61, snr_db=24.0)
    scenario = pll_stim.Scenario(LANES)
    plan = [(0, 1, True, 300), (0, 0, False, -100), (0, 0, False, 120), (0, 0, True, 150), (1, 0, False, -180),
            (1, 0, True, 90), (1, 0, False, 120), (0, 0, False, -60), (0, 0, False, 40)]
    for s_half, first_after_lock, drop, word_step in plan:
        cfg = pll_stim.default_cfg(1, s_half=s_half)
        data, heads, foe_delta = channel.superframe(pll_stim.S_MAX >> s_half, 64, word_step)
        scenario.add(cfg, header(first_after_lock, foe_delta), heads, data, drop_after=drop)

    # the word changes at the boundary of the dropped superframe, so the change is the correction and not a foe_delta
    scenario.frames[0]["hdr"]["correction"] = scenario.frames[1]["hdr"]["foe_delta"]
    scenario.frames[1]["hdr"]["foe_delta"] = 0
    scenario.write(outdir)
    starts = [start for start, _ in scenario.history]
    trends = [trend for _, trend in scenario.history]
    correction = scenario.frames[0]["hdr"]["correction"]
    zero = correction != 0 and np.all(starts[0] == 256 * correction) and starts[1].any()
    held = (trends[4].tolist() == (trends[3] >> 1).tolist() and trends[6].tolist() == trends[5].tolist()
            and trends[7].tolist() == np.clip(trends[6] << 1, -limit, limit - 1).tolist())
    formed = all(trends[index].any() for index in (2, 3, 5, 8)) and not any(trends[index].any() for index in range(2))
    if not (zero and held and formed):
        raise SystemExit(f"trend_gap: unexpected seeds or trends {[trend.tolist() for trend in trends]}")


def turn_lanes(data, turns):
    """Turns each (polarization, lane, words) of a superframe at that many words of the FOE scale, or from a given
    symbol on with (polarization, lane, words, symbol)."""
    for pol, lane, word, *start in turns:
        ramp = np.maximum(np.arange(pll_stim.S_MAX) - (start[0] if start else 0), 0) * 2 * np.pi / (1 << 20)
        turned = (data[pol, lane, :, 0] + 1j * data[pol, lane, :, 1]) * np.exp(1j * word * ramp)
        data[pol, lane, :, 0] = np.clip(np.floor(turned.real + 0.5), -512, 511)
        data[pol, lane, :, 1] = np.clip(np.floor(turned.imag + 0.5), -512, 511)


def lock(outdir, fmt, seed, snr_db, p_lengths):
    # some lanes turn away from the carrier, by about 1/P turn per symbol and by less, so that their segments are
    # flagged, in superframes of every given P
    channel = pll_stim.Channel(LANES, fmt, seed, snr_db=snr_db)
    scenario = pll_stim.Scenario(LANES)
    for number, p_len in enumerate(p_lengths):
        cfg = pll_stim.default_cfg(fmt)
        cfg["p"] = p_len
        cfg["joint"] = number % 2
        data, heads, foe_delta = channel.superframe(pll_stim.S_MAX, p_len)
        if number > 0:
            turn_lanes(data, ((0, 2, (1 << 20) // p_len - 300), (1, 5, 9000), (0, 6, 20000), (1, 6, 20000)))
        # lane 3 of X starts to turn late in a segment at P = 32, which its next segment flags
        if p_len == 32:
            turn_lanes(data, ((0, 3, 16384, 3 * p_len + 24),))
        scenario.add(cfg, header(int(number == 0), foe_delta), heads, data)
    scenario.write(outdir)
    if scenario.flagged == 0:
        raise SystemExit(f"{Path(outdir).name}: no segment flagged")
    # a lane flagged in every segment but the last restarts from the window in the next superframe, and a QPSK lane
    # keeps its flag below the limit until it settles and, at P = 32, passes it back to the segment before
    if fmt == 0 and (scenario.restarted == 0 or scenario.held == 0 or scenario.back == 0):
        raise SystemExit(f"{Path(outdir).name}: {scenario.restarted} restarts, {scenario.held} held flags, "
                         f"{scenario.back} flags passed back")
    print(f"{Path(outdir).name}: {scenario.flagged} segments flagged, {scenario.held} of them held and "
          f"{scenario.back} passed back, {scenario.restarted} lane starts from the window")


def drift(outdir, fmt, seed, snr_db):
    # lane 3 of X runs 1,000 words (49 MHz) from the carrier in the second and third superframe, beyond the departure
    # bound, and lane 4 of Y 600 words in the third, inside it
    channel = pll_stim.Channel(LANES, fmt, seed, snr_db=snr_db)
    scenario = pll_stim.Scenario(LANES)
    plan = ((1, ()), (0, ((0, 3, 1000),)), (0, ((0, 3, 1000), (1, 4, 600))), (0, ()), (0, ()))
    for number, (first_after_lock, turns) in enumerate(plan):
        cfg = pll_stim.default_cfg(fmt)
        cfg["joint"] = int(number == 3)
        data, heads, foe_delta = channel.superframe(pll_stim.S_MAX, cfg["p"])
        turn_lanes(data, turns)
        scenario.add(cfg, header(first_after_lock, foe_delta), heads, data)
    scenario.write(outdir)
    if scenario.departed == 0 or scenario.regrouped == 0:
        raise SystemExit(f"{Path(outdir).name}: {scenario.departed} departures, {scenario.regrouped} group starts")
    print(f"{Path(outdir).name}: {scenario.departed} departures, {scenario.regrouped} lane starts from the group "
          f"median")


def drift_group(outdir, fmt, seed, snr_db, plan):
    """plan: first after lock and the (polarization, lane, words) turns of each superframe."""
    channel = pll_stim.Channel(LANES, fmt, seed, snr_db=snr_db)
    scenario = pll_stim.Scenario(LANES)
    for first_after_lock, turns in plan:
        cfg = pll_stim.default_cfg(fmt)
        data, heads, foe_delta = channel.superframe(pll_stim.S_MAX, cfg["p"])
        turn_lanes(data, turns)
        scenario.add(cfg, header(first_after_lock, foe_delta), heads, data)
    scenario.write(outdir)
    counts = (f"{scenario.departed} departures, {scenario.regrouped} lane starts from the group median, "
              f"{scenario.retargeted} from the window, {scenario.repeated} repeated and {scenario.far} far "
              f"departures, {scenario.unsettled} lanes flagged with their group")
    if min(scenario.regrouped, scenario.retargeted, scenario.repeated, scenario.far, scenario.unsettled) == 0:
        raise SystemExit(f"{Path(outdir).name}: {counts}")
    print(f"{Path(outdir).name}: {counts}")


def quarter(sample, turns):
    i, q = sample
    for _ in range(turns % 4):
        i, q = -q, i
    return (i, q)


def head_step(outdir, fmt, seed, snr_db, offset_hz=20e6, first_pilot=None, turns=(1, -1, 2)):
    """A quarter or half turn inside the head of some lanes, from pilot 1, 2 or 3 on, that holds to the end of the
    sub-block."""
    channel = pll_stim.Channel(LANES, fmt, seed, snr_db=snr_db, offset_hz=offset_hz)
    scenario = pll_stim.Scenario(LANES)
    for number in range(4):
        cfg = pll_stim.default_cfg(fmt)
        data, heads, foe_delta = channel.superframe(pll_stim.S_MAX, cfg["p"])
        for k in range(LANES):
            if number == 0 or (k + number) % 3:
                continue
            first = 1 + (k + number) % 4 % 3 if first_pilot is None else first_pilot
            turn = turns[(k // 3 + number) % len(turns)]
            head, phase, freq, lfsr = heads[k]
            turned = [[quarter(sample, turn) if i >= first else sample for i, sample in enumerate(pilots)]
                      for pilots in head]
            heads[k] = (turned, phase, freq, lfsr)
            data[:, k, first:] = pll_stim.rotate(data[:, k, first:], turn * np.pi / 2)
        scenario.add(cfg, header(int(number == 0), foe_delta), heads, data)
    scenario.write(outdir)


def main():
    out = Path(sys.argv[1])
    w_small = [pll_stim.imbalance(0.03, 3), pll_stim.imbalance(-0.02, -2)]
    stream(out / "qpsk", 0, 11, [
        ({}, 1, 0, False, 600),
        ({"kp": 3, "ki": 9}, 0, 0, False, -600),
        ({}, 0, 0, True, 0),
        ({}, 0, 37, False, 250),
        ({"joint": 1}, 0, 0, False, 0),
        ({"kp": 5, "ki": 12}, 0, 300, False, -120),
    ], snr_db=14.0, w=w_small)
    stream(out / "qam16", 1, 21, [
        ({"s_half": 1}, 1, 0, False, 400),
        ({"s_half": 1}, 0, 0, False, -400),
        ({"s_half": 1, "joint": 1}, 0, 0, False, 180),
        ({"s_half": 1, "joint": 1, "ki": 6}, 0, 0, True, 0),
        ({"s_half": 1}, 0, 90, False, -300),
        ({"s_half": 1}, 1, 0, True, -300),
        ({"s_half": 1}, 1, 0, False, 500),
        ({"s_half": 1, "kp": 2, "ki": 15}, 0, 0, False, -200),
    ], snr_db=22.0, w=w_small)
    stream(out / "qam64", 2, 31, [
        ({}, 1, 0, False, -500),
        ({}, 0, 0, False, 500),
        ({"joint": 1}, 0, 0, False, 60),
        ({"kp": 5, "ki": 11}, 0, 0, False, 0),
        ({"s_half": 1}, 0, 600, False, 0),
        ({"s_half": 1}, 0, 0, False, 0),
    ], snr_db=32.0, w=w_small)
    loop_delay(out / "delay")
    seed_limits(out / "seed_limits")
    trend_gap(out / "trend_gap")
    lock(out / "lock_qpsk", 0, 71, 12.0, [64, 32, 64, 128])
    lock(out / "lock_qam16", 1, 73, 20.0, [128, 32, 128])
    drift(out / "drift_qam64", 2, 77, 30.0)
    drift(out / "drift_qam16", 1, 79, 22.0)
    # lanes 0 to 2 of X run 2,400 words off, which would move a group mean by 900 words, and six lanes of Y split
    # 1,000 words either side, so that half the group departs
    far = tuple((0, lane, 2400) for lane in range(3))
    split = tuple((1, lane, 1000 if lane < 3 else -1000) for lane in (0, 1, 2, 5, 6, 7))
    drift_group(out / "drift_group_qam64", 2, 83, 30.0, [(1, ()), (0, far + split), (0, far), (0, ()), (0, ())])
    head_step(out / "head_step_qam64", 2, 89, 30.0)
    head_step(out / "head_step_qpsk", 0, 91, 14.0)
    # quarter turns at head pilot 2, most of them against the carrier advance between two pilots
    head_step(out / "head_step_2g_qam64", 2, 93, 30.0, offset_hz=2e9, first_pilot=2, turns=(-1, -1, 1))
    head_step(out / "head_step_m1g5_qam16", 1, 95, 20.0, offset_hz=-1.5e9, first_pilot=2, turns=(1, 1, -1))
    stream(out / "reset", 1, 41, [
        ({}, 1, 0, False, 0),
        ({"joint": 1}, 0, 0, False, 0),
        ({}, 1, 0, False, 0, True),
        ({}, 0, 0, False, 0),
    ], snr_db=22.0, w=w_small)


if __name__ == "__main__":
    main()

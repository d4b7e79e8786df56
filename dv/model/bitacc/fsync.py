from functools import lru_cache

import numpy as np

from .fixed import lfsr_run, lfsr_step, rnd, sat

HUNT, VERIFY, LOCK = 0, 1, 2
CHECK_DELAY = 8
SWITCH_EXCESS = 3
# a verify with a miss may last 2K + 1 checks, which lds_foe can only span up to this K at LANES = 8
TOLERANT_K_MAX = 7
# a head below this energy fails the hunt, so a candidate partly in all-zero input cannot pass by chance
HEAD_FLOOR = 6
# every head must carry at least this fraction of the four heads, so one head never carries a pass alone
HEAD_BALANCE = 10
QUARTER = np.array([[2, 1], [3, 0]])


def coarse(v):
    return sat(rnd(v, 4), 5)


def turn(vector, k):
    x, y = vector[..., 0], vector[..., 1]
    k = k & 3
    return np.stack([np.select([k == 0, k == 1, k == 2], [x, -y, -x], y),
                     np.select([k == 0, k == 1, k == 2], [y, x, -y], -x)], axis=-1)


def mag(vector):
    a = np.abs(vector[..., 0])
    b = np.abs(vector[..., 1])
    return np.maximum(a, b) + ((3 * np.minimum(a, b)) >> 3)


@lru_cache(maxsize=None)
def sub_block_state(seed, k, s, p):
    state = seed
    for _ in range(k * 4 * (3 + s // p)):
        state = lfsr_step(state)
    return state


def quarters(state, pilots):
    """Quarter index (pilots, POLS) of the next pilots from an LFSR state."""
    bits, _ = lfsr_run(state, 4 * pilots)
    bits = bits.reshape(pilots, 2, 2)
    return QUARTER[bits[..., 0], bits[..., 1]]


def products(symbols, p):
    """Per stream symbol: e (POLS, M), lag-1 product (POLS, M, 2) and lag-P product (POLS, M, 2)."""
    x = symbols[..., 0]
    y = symbols[..., 1]
    energy = x * x + y * y
    lag1 = np.zeros(symbols.shape, dtype=np.int64)
    lag1[:, :-1, 0] = x[:, 1:] * x[:, :-1] + y[:, 1:] * y[:, :-1]
    lag1[:, :-1, 1] = y[:, 1:] * x[:, :-1] - x[:, 1:] * y[:, :-1]
    lagp = np.zeros(symbols.shape, dtype=np.int64)
    lagp[:, p:, 0] = x[:, p:] * x[:, :-p] + y[:, p:] * y[:, :-p]
    lagp[:, p:, 1] = y[:, p:] * x[:, :-p] - x[:, p:] * y[:, :-p]
    return energy, lag1, lagp


def hunt_terms(symbols, cfg, s):
    """Ratio test (candidates,) and head energies (4, candidates) of every candidate start m0 whose symbols are all
    in the stream."""
    p = cfg.p
    count = symbols.shape[1]
    energy, lag1, lagp = products(symbols, p)
    total = energy.sum(axis=0)
    candidates = max(count - 3 * s - 4, 0)
    m0 = np.arange(candidates)

    zh = np.zeros((candidates, 2), dtype=np.int64)
    heads = np.zeros((4, candidates), dtype=np.int64)
    for k in range(4):
        head = quarters(sub_block_state(cfg.seed, k, s, p), 4)
        for n in range(3):
            index = m0 + k * s + n
            for pol in range(2):
                zh += turn(lag1[pol, index], (head[n, pol] - head[n + 1, pol]) % 4)
            heads[k] += total[index] + total[index + 1]

    w = np.zeros((candidates, 2), dtype=np.int64)
    ew = np.zeros(candidates, dtype=np.int64)
    body = quarters(cfg.seed, 3 + s // p)
    pilot = np.concatenate([body[:1], body[4:]])
    for j in range(1, s // p):
        index = m0 + j * p
        for pol in range(2):
            w += turn(lagp[pol, index], (pilot[j - 1, pol] - pilot[j, pol]) % 4)
        ew += total[index] + total[index - p]

    return 256 * (mag(zh) + mag(w)) > cfg.hunt_thr * (heads.sum(axis=0) + ew), heads


def balanced(heads, balance=None):
    """Heads (4, candidates) that pass the floor and the balance test."""
    weakest = heads.min(axis=0)
    return (weakest >= HEAD_FLOOR) & ((HEAD_BALANCE if balance is None else balance) * weakest >= heads.sum(axis=0))


def hunt_pass(symbols, cfg, s):
    """Pass flag of every candidate start m0 whose symbols are all in the stream."""
    ratio, heads = hunt_terms(symbols, cfg, s)
    return ratio & balanced(heads)


def head_check(symbols, start, state, threshold):
    head = quarters(state, 4)
    zc = np.zeros(2, dtype=np.int64)
    ec = 0
    for n in range(3):
        for pol in range(2):
            a = symbols[pol, start + n]
            b = symbols[pol, start + n + 1]
            product = np.array([b[0] * a[0] + b[1] * a[1], b[1] * a[0] - b[0] * a[1]])
            zc += turn(product, (head[n, pol] - head[n + 1, pol]) % 4)
            ec += int((a * a).sum() + (b * b).sum())
    return 256 * int(mag(zc)) > threshold * ec


def run(beats, cfg, lanes, s_max, commits=()):
    """beats: (U, POLS, LANES, 2) accepted input beats. Returns the aligned beats that leave, in formation order.

    commits: (u, cfg) pairs, a commit that becomes pending once input beat u is accepted. Each aligned beat is a
    dict with u (the input beat that formed it), start (stream symbol of its lane 0), lane, valid, beat, cfg, sof,
    eof, abandon, sb_first, sb_miss, sb_lfsr, hit, first_after_lock, state and switch. The beat formed with input
    beat U uses only beat U - 1 and is in the list only when its lane is 0."""
    symbols = np.moveaxis(beats, 0, 1).reshape(2, -1, 2)
    rough = coarse(symbols)
    hunt_cache = {}

    def passes_for(active):
        key = (active.seed, active.s_half, active.p_sel, active.hunt_thr)
        if key not in hunt_cache:
            hunt_cache[key] = hunt_pass(rough, active, active.s(s_max))
        return hunt_cache[key]

    loads = (cfg.iq_load, cfg.skew_load)
    active = cfg.copy(iq_load=0, skew_load=0)
    commits = sorted(commits, key=lambda item: item[0])
    pending_cfg = None
    restart = 0

    state = HUNT
    counter = 0
    missed = False
    framing = None
    framing_id = 0
    checks = {}
    candidate = None
    candidate_id = 0
    candidate_checks = {}
    in_progress = False
    first_after_lock = False
    out = []
    for u in range(beats.shape[0] + 1):
        lane = framing["lane"] if framing is not None else 0
        if u == beats.shape[0] and lane != 0:
            break

        # a commit still pending when the lock is lost applies at once, as any commit while unlocked
        arrived = []
        while commits and commits[0][0] <= u:
            arrived.append(commits.pop(0)[1])
        for pending_cfg in ([pending_cfg] if pending_cfg is not None else []) + arrived:
            if state != LOCK and not in_progress:
                if (pending_cfg.seed, pending_cfg.s_half, pending_cfg.p_sel) != (active.seed, active.s_half,
                                                                                   active.p_sel):
                    restart = u
                    candidate = None
                loads = (loads[0] | pending_cfg.iq_load, loads[1] | pending_cfg.skew_load)
                active = pending_cfg.copy(iq_load=0, skew_load=0)
                pending_cfg = None

        before = state
        missed_before = missed
        beat = None
        locked_cfg = framing["cfg"] if framing is not None else None
        if framing is not None:
            beat = framing["next"]
            framing["next"] = (beat + 1) % framing["cfg"].s(s_max)
        start = (u - 1) * lanes + lane

        # the candidate framing forms its own beat and checks its own heads
        cand_beat = None
        if candidate is not None:
            cand_beat = candidate["next"]
            cand_s = active.s(s_max)
            candidate["next"] = (cand_beat + 1) % cand_s
            if cand_beat % (cand_s // lanes) == 0:
                sb_state = sub_block_state(active.seed, cand_beat // (cand_s // lanes), cand_s, active.p)
                cand_start = (u - 1) * lanes + candidate["lane"]
                candidate_checks[u + CHECK_DELAY] = (candidate_id, head_check(rough, cand_start, sb_state,
                                                                              active.check_thr))

        # head check of the beat formed CHECK_DELAY beats ago
        result = checks.pop(u, None)
        decided = result is not None and result[0] == framing_id and state != HUNT
        if decided:
            if state == VERIFY:
                # the first miss restarts the count and raises the need to K + 1, the second drops the framing
                if result[1]:
                    counter += 1
                    if counter >= active.sync_k + missed:
                        state = LOCK
                        counter = 0
                elif not missed and active.sync_k <= TOLERANT_K_MAX:
                    missed = True
                    counter = 0
                else:
                    state = HUNT
                    framing = None
            else:
                # a match only takes one miss back, so chance matches in noise cannot hold the lock
                if result[1]:
                    counter = max(counter - 1, 0)
                else:
                    counter += 1
                    if counter >= active.sync_l:
                        state = HUNT
                        framing = None

        # candidate result, and the switch once it has K matches and the old lock has failed
        held = candidate is not None
        switch = False
        result = candidate_checks.pop(u, None)
        if held and result is not None and result[0] == candidate_id:
            if result[1]:
                candidate["count"] = min(candidate["count"] + 1, active.sync_k + 1)
            elif not candidate["missed"] and active.sync_k <= TOLERANT_K_MAX:
                candidate["missed"] = True
                candidate["count"] = 0
            else:
                candidate = None
        # never onto a sof, which would decide the tail status of the old framing's last superframe
        if candidate is not None and before != VERIFY and cand_beat != active.s(s_max) - 1 and (
                state == HUNT or counter >= SWITCH_EXCESS):
            ready = candidate["count"] >= active.sync_k + candidate["missed"]
            # a candidate whose miss pushes its lock past its superframe goes on verifying as the framing
            late = candidate["missed"] and cand_beat == active.s(s_max) - 2
            if ready or late:
                switch = True
                state = LOCK if ready else VERIFY
                counter = 0 if ready else candidate["count"]
                missed = candidate["missed"]
                first_after_lock = True
                framing_id += 1
                framing = dict(lane=candidate["lane"], next=candidate["next"], first=True, cfg=active)
                candidate = None

        # hunt hit, decided with beat t0 + 3B + 11 and acting on the next one
        b_len = active.s(s_max) // lanes
        t0 = u - 3 * b_len - 12
        # a framing in VERIFY that missed earlier gives way to a new hit, unless a result of it is decided now
        renewed = False
        open_verify = before == VERIFY and missed_before and not decided
        if not held and not switch and t0 >= restart and (before == LOCK or (state == HUNT and before == HUNT)
                                                          or open_verify):
            passes = passes_for(active)
            if (t0 + 1) * lanes <= passes.size:
                passing = np.flatnonzero(passes[t0 * lanes:(t0 + 1) * lanes])
                if passing.size:
                    hit_lane = int(passing[0])
                    first_beat = (3 * b_len + 12) % active.s(s_max)
                    names_framing = (framing is not None and hit_lane == lane and beat == first_beat - 1
                                     and active.s(s_max) == locked_cfg.s(s_max))
                    if before == HUNT or (open_verify and not names_framing):
                        renewed = before == VERIFY
                        state = VERIFY
                        counter = 0
                        missed = False
                        first_after_lock = True
                        framing_id += 1
                        framing = dict(lane=hit_lane, next=first_beat, first=True, cfg=active)
                    elif before == LOCK and not names_framing:
                        candidate_id += 1
                        candidate = dict(lane=hit_lane, next=first_beat, count=0, missed=False)

        valid = before != HUNT and state != HUNT and not switch and not renewed
        # a verify that its miss carried past the hunted superframe starts the next one
        starts = state == LOCK or (state == VERIFY and missed)
        record = dict(u=u, start=start, lane=lane, valid=valid, beat=beat, state=state, sof=False, eof=False,
                      abandon=False, sb_first=False, sb_miss=False, sb_lfsr=0, hit=False, first_after_lock=False,
                      cfg=None, switch=switch)
        if valid:
            record["hit"] = framing.pop("first", False)
            if beat == 0:
                if starts:
                    stamp = pending_cfg if pending_cfg is not None else active
                    if pending_cfg is not None:
                        loads = (loads[0] | pending_cfg.iq_load, loads[1] | pending_cfg.skew_load)
                        if (pending_cfg.seed, pending_cfg.s_half, pending_cfg.p_sel) != (active.seed, active.s_half,
                                                                                           active.p_sel):
                            # the new bank reaches the hunt two beats later
                            restart = u + 2
                            candidate = None
                        active = pending_cfg.copy(iq_load=0, skew_load=0)
                        pending_cfg = None
                    framing["cfg"] = stamp.copy(iq_load=loads[0], skew_load=loads[1])
                    loads = (0, 0)
                else:
                    framing["cfg"] = active
            frame_cfg = framing["cfg"]
            s = frame_cfg.s(s_max)
            b_len = s // lanes
            record["cfg"] = frame_cfg
            if beat % b_len == 0:
                sb_state = sub_block_state(frame_cfg.seed, beat // b_len, s, frame_cfg.p)
                match = head_check(rough, start, sb_state, active.check_thr)
                checks[u + CHECK_DELAY] = (framing_id, match)
                record.update(sb_first=True, sb_miss=not match, sb_lfsr=sb_state)
            if beat == 0 and starts:
                record["sof"] = True
                record["first_after_lock"] = first_after_lock
                first_after_lock = False
                in_progress = True
            if beat == s - 1 and in_progress:
                record["eof"] = True
                in_progress = False
        elif in_progress and before != HUNT:
            record["abandon"] = True
            in_progress = False
        out.append(record)
    return out

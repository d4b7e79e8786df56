import numpy as np

from .fixed import HEAD_PILOTS, lfsr_step, pilot_positions

# pass margin per format in input lsbs
PASS_MARGIN = (0, 48, 64)


def pilot_reference(sb_lfsr, s, p, fmt, g, outer):
    """Known pilots of every lane: (POLS, LANES, count, 2) at the pilot positions of one sub-block."""
    positions = np.flatnonzero(pilot_positions(s, p))
    state = np.asarray(sb_lfsr, dtype=np.int64).copy()
    bits = np.empty((positions.size, 4) + state.shape, dtype=np.int64)
    for index in range(positions.size):
        for b in range(4):
            state = lfsr_step(state)
            bits[index, b] = state & 1
    level = (2 * bits - 1) * (outer << g)
    reference = np.stack([level[:, 0:2], level[:, 2:4]])
    return positions, np.moveaxis(reference, -1, 1)


def pilot_turns(p, q, reference, fmt):
    candidates = np.stack([p, q, -p, -q])
    error = np.abs(candidates - reference[None]).sum(axis=-1)
    turn = np.argmin(error, axis=0)
    chosen = np.take_along_axis(candidates, turn[None, ..., None], axis=0)[0]
    passed = np.all(chosen * np.sign(reference) >= PASS_MARGIN[fmt], axis=-1)
    return turn, passed


def run(p, q, sb_lfsr, cfg, s):
    """p, q: BPS output (POLS, LANES, S, 2); returns turn and erase per (POLS, LANES, segment)."""
    positions, reference = pilot_reference(sb_lfsr, s, cfg.p, cfg.fmt, cfg.g, cfg.outer)
    turn, passed = pilot_turns(p[:, :, positions], q[:, :, positions], reference, cfg.fmt)

    # head vote
    votes = np.stack([((turn[..., :HEAD_PILOTS] == k) & passed[..., :HEAD_PILOTS]).sum(axis=-1) for k in range(4)])
    head_turn = np.argmax(votes, axis=0)
    head_pass = votes.max(axis=0) >= 3

    segments = s // cfg.p
    opening_turn = np.concatenate([head_turn[..., None], turn[..., HEAD_PILOTS:]], axis=-1)
    opening_pass = np.concatenate([head_pass[..., None], passed[..., HEAD_PILOTS:]], axis=-1)
    assert opening_turn.shape[-1] == segments

    applied = np.zeros_like(opening_turn)
    erase = np.zeros_like(opening_pass)
    previous = np.zeros(opening_turn.shape[:-1], dtype=np.int64)
    for segment in range(segments):
        if segment < segments - 1:
            agree = opening_turn[..., segment] == opening_turn[..., segment + 1]
            applied[..., segment] = np.where(agree, opening_turn[..., segment], previous)
            erase[..., segment] = ~opening_pass[..., segment] | ~opening_pass[..., segment + 1]
        else:
            applied[..., segment] = opening_turn[..., segment]
            erase[..., segment] = ~opening_pass[..., segment] | (opening_turn[..., segment] != previous)
        previous = applied[..., segment]
    return applied, erase

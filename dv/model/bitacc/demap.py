import numpy as np

from .fixed import LLR_N, lfsr_step, rnd

# pilots decided in another quadrant stay out of the noise estimate, off only for measurements
leave_out = True


def superframe_pilot_bits(seed, pilot):
    """Pilot bits (count, 4) in natural order for the pilot slots of one superframe."""
    count = int(np.count_nonzero(pilot))
    bits = np.empty((count, 4), dtype=np.int64)
    state = seed
    for index in range(count):
        for b in range(4):
            state = lfsr_step(state)
            bits[index, b] = state & 1
    return bits


def msb(value):
    return int(value).bit_length() - 1


def scale(noise, llr_scale):
    e_n = msb(noise)
    n_n = noise << (15 - e_n)
    if llr_scale == 0:
        return 0, 15
    e_l = msb(llr_scale)
    l_n = llr_scale << (7 - e_l)
    return (l_n << 20) // n_n, e_n - e_l + 15


def metrics(z, g, m):
    """Max-log metrics D_j (..., m) of one component, most significant label bit first."""
    l = np.arange(1 << m)
    levels = (2 * l - (1 << m) + 1) << g
    code = l ^ (l >> 1)
    distance = (np.asarray(z, dtype=np.int64)[..., None] - levels) ** 2
    out = []
    for j in range(m):
        one = ((code >> (m - 1 - j)) & 1) == 1
        out.append(distance[..., one].min(axis=-1) - distance[..., ~one].min(axis=-1))
    return np.stack(out, axis=-1)


class Demap:
    def __init__(self):
        self.estimate = [0, 0]
        self.valid = [False, False]

    def run(self, value, pilot, erase, cfg, s, first_after_lock):
        """value: (POLS, N, 2); returns LLRs (POLS, N, 6)."""
        g, m, outer = cfg.g, cfg.m, cfg.outer
        if first_after_lock:
            self.valid = [False, False]

        llr = np.zeros(value.shape[:2] + (LLR_N,), dtype=np.int64)
        lanes = value.shape[1] // s
        self.pilots_used = 0
        bits = superframe_pilot_bits(cfg.seed, pilot)
        pilot_index = np.flatnonzero(pilot)
        window = pilot_index < (s // 2) * lanes
        for pol in range(2):
            noise = self.estimate[pol] if self.valid[pol] else max(8, cfg.noise_default)
            k, sh = scale(noise, cfg.llr_scale)
            d = np.concatenate([metrics(value[pol, :, 0], g, m), metrics(value[pol, :, 1], g, m)], axis=-1)
            out = np.clip(rnd(d * k, sh), -31, 31)
            out[pilot | erase[pol]] = 0
            llr[pol, :, :2 * m] = out

            used = window & ~erase[pol, pilot_index]
            # a pilot decided in another quadrant was turned by a step or slip, not by noise
            if leave_out:
                known = bits[:, 2 * pol:2 * pol + 2] == 1
                used &= ~((value[pol, pilot_index] >= 0) != known).any(axis=-1)
            reference = (2 * bits[used][:, 2 * pol:2 * pol + 2] - 1) * (outer << g)
            error = value[pol, pilot_index[used]] - reference
            energy = int((error ** 2).sum())
            n_c = 2 * int(used.sum())
            self.pilots_used += n_c
            if n_c:
                self.estimate[pol] = min(65535, max(8, (16 * energy) // n_c))
                self.valid[pol] = True
        return llr

import numpy as np

from .fixed import PQ_W, rnd, sat, slicer

TAPS = 7
ACC_W = 20
DELAY = 7


class Skew:
    def __init__(self):
        self.acc = np.zeros((2, 2, TAPS), dtype=np.int64)
        self.acc[..., 3] = 1024 * 256
        self.pending = []
        self.issued = 0

    def apply_due(self):
        while self.pending and self.pending[0][0] <= self.issued - DELAY:
            _, update = self.pending.pop(0)
            self.acc = sat(self.acc + update, ACC_W)

    def run(self, value, erase, cfg, lanes):
        """value: (POLS, N, 2) natural-order slots of one superframe; returns the equalized slots."""
        # the update of beat b lands when beat b + 6 issues, so only the last six are still pending here
        if cfg.skew_freeze or cfg.skew_load:
            self.apply_due()
            self.pending = []
        if cfg.skew_load:
            self.acc = np.asarray(cfg.skew_taps, dtype=np.int64) * 256

        count = value.shape[1]
        self.updates_used = 0
        x = np.moveaxis(value, -1, 1).astype(np.int64)
        padded = np.concatenate([np.zeros((2, 2, 3), np.int64), x, np.zeros((2, 2, 3), np.int64)], axis=-1)
        out = np.empty_like(x)
        for beat in range(count // lanes):
            self.apply_due()
            taps = self.acc >> 8

            # window row t holds x[n + 3 - t]
            start = beat * lanes
            window = np.stack([padded[..., start + 6 - t:start + 6 - t + lanes] for t in range(TAPS)], axis=-1)
            y = sat(rnd((window * taps[:, :, None, :]).sum(axis=-1), 10), PQ_W)
            out[..., start:start + lanes] = y

            if not cfg.skew_freeze:
                slot = 8 * (beat % (lanes // 8)) + 4 if lanes >= 8 else lanes // 2
                error = slicer(y[..., slot], cfg.fmt) - y[..., slot]
                sign = np.sign(error)
                neighbours = slicer(window[:, :, slot, :], cfg.fmt)
                update = rnd(sign[..., None] * neighbours * 256, cfg.skew_mu)
                update[erase[:, start + slot]] = 0
                self.updates_used += int((~erase[:, start + slot]).sum())
                self.pending.append((self.issued, update))
            self.issued += 1
        return np.moveaxis(out, 1, -1)

import argparse

import numpy as np
from scipy.special import erfc

import channel
import float_model
import tx


def closed_form(fmt, snr_db):
    m = tx.bits_per_dim(fmt)
    levels = tx.component_levels(m)
    labels = tx.component_to_bits(levels, m)
    snr = 10 ** (np.asarray(snr_db, dtype=float) / 10)
    sigma = np.sqrt(tx.symbol_energy(fmt) / snr / 2)

    # exact per-dimension Gray PAM, decision thresholds at the even integers
    edges = np.concatenate([[-np.inf], levels[:-1] + 1.0, [np.inf]])
    total = np.zeros_like(sigma)
    for sent, sent_label in zip(levels, labels):
        for decided, decided_label in enumerate(labels):
            wrong = int(np.sum(sent_label != decided_label))
            if wrong:
                upper = 0.5 * erfc((edges[decided] - sent) / (np.sqrt(2) * sigma))
                lower = 0.5 * erfc((edges[decided + 1] - sent) / (np.sqrt(2) * sigma))
                total = total + wrong * (upper - lower)
    return total / (levels.size * m)


def closed_form_snr(fmt, target=1e-3):
    low, high = 0.0, 40.0
    for _ in range(60):
        middle = (low + high) / 2
        if closed_form(fmt, middle) > target:
            low = middle
        else:
            high = middle
    return (low + high) / 2


def model_ber(case, snr_db, settings=None, skip=0):
    case.snr_db = snr_db
    result = float_model.run(channel.run(case), settings, skip=skip)
    return result.ber, result


def model_snr(case, settings=None, target=1e-3, skip=0, points=None):
    # interpolate log BER linearly in SNR between bracketing runs
    snr = closed_form_snr(case.fmt, target)
    trials = []
    for _ in range(12):
        ber, _ = model_ber(case, snr, settings, skip)
        trials.append((snr, ber))
        below = [trial for trial in trials if trial[1] <= target]
        above = [trial for trial in trials if trial[1] > target]
        if below and above:
            (low_snr, low_ber), (high_snr, high_ber) = max(above), min(below)
            slope = (np.log10(high_ber) - np.log10(low_ber)) / (high_snr - low_snr)
            estimate = low_snr + (np.log10(target) - np.log10(low_ber)) / slope
            if abs(estimate - snr) < 0.02:
                break
            snr = estimate
        else:
            snr += 0.5 if not below else -0.5
    if points is not None:
        points.extend(trials)
    return snr


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", nargs="+")
    parser.add_argument("--superframes", type=int)
    parser.add_argument("--lanes", type=int)
    parser.add_argument("--skip", type=int, default=1)
    args = parser.parse_args()
    for name in args.case:
        overrides = {key: value for key, value in (("superframes", args.superframes), ("lanes", args.lanes)) if value}
        case = channel.Case.load(name, **overrides)
        settings = float_model.Settings(**case.model)
        points = []
        snr = model_snr(case, settings, skip=args.skip, points=points)
        trials = ", ".join(f"{value:.2f} dB {rate:.3e}" for value, rate in points)
        print(f"{case.name}: model 1e-3 at {snr:.2f} dB, closed form {closed_form_snr(case.fmt):.2f} dB ({trials})")


if __name__ == "__main__":
    main()

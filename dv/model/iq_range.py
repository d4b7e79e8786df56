import argparse
from concurrent.futures import ProcessPoolExecutor

import numpy as np

import channel
import float_model

POINTS = ((0.15, 15), (0.15, 20), (0.2, 15), (0.2, 20), (-0.2, -20), (0.25, 20), (0.25, 25), (0.3, 25), (0.3, 30))


def measure(arguments):
    gain, phase, superframes, snr = arguments
    case = channel.Case.load("qam16_impaired", superframes=superframes, tone_cross=superframes // 2 * 128 * 512,
                             gain_imbalance=gain, phase_imbalance_deg=phase, snr_db=snr)
    received = channel.run(case)
    accept = channel.Case.load("qam16_impaired")
    result = float_model.run(received, float_model.Settings(**accept.model), skip=1)

    # C after 2^18 symbols per polarization (128 blocks of 16 lane clocks) and at the end
    w0 = float_model.effective_matrices(received)
    history = result.c_history
    early, final = [], []
    for pol in range(2):
        target, _ = float_model.symmetric_target(w0[pol])
        early.append(np.linalg.norm(history[min(len(history) - 1, 128)][pol] - target) / np.linalg.norm(target))
        final.append(np.linalg.norm(history[-1][pol] - target) / np.linalg.norm(target))
    last = result.erased[:, -case.lanes * case.s:].mean()
    return gain, phase, early, final, last


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--superframes", type=int, default=12)
    parser.add_argument("--snr", type=float, default=22.0)
    parser.add_argument("--jobs", type=int, default=3)
    args = parser.parse_args()
    work = [(gain, phase, args.superframes, args.snr) for gain, phase in POINTS]
    with ProcessPoolExecutor(args.jobs) as pool:
        for gain, phase, early, final, last in pool.map(measure, work):
            print(f"eps_g {gain:+.2f} phi_e {phase:+3d} deg: C error after 2^18 symbols X {early[0]:.4f} "
                  f"Y {early[1]:.4f}, after {args.superframes} superframes X {final[0]:.4f} Y {final[1]:.4f}, "
                  f"erased in the last superframe {last:.4f}")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Pulse filter loss, ideal bound and search detector rates by Monte Carlo."""

import argparse
import os
import sys

import numpy as np
from scipy import stats

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "scripts"))
import gen_acq_tables  # noqa: E402
import trn_gen  # noqa: E402

MAG_MAX = 2**20 - 1
ESUM_MAX = 2**28 - 1


def filter_loss(taps):
    """Loss of a sample-grid filter against the whole pulse, mean and worst over the sample phase."""
    taps = np.asarray(taps, dtype=np.float64)
    gains = []
    for phase in np.linspace(0.0, 1.0, 40, endpoint=False):
        best = 0.0
        for centre in range(-3, 4):
            grid = np.arange(len(taps)) - len(taps) // 2 + centre
            pulse = trn_gen.raised_cosine(grid - phase)
            best = max(best, (taps @ pulse) ** 2 / (taps @ taps) / trn_gen.pulse_energy(phase))
        gains.append(best)
    gains = np.array(gains)
    return -10 * np.log10(gains.mean()), -10 * np.log10(gains.min())


def ideal_bound(snr_db, symbols, positions, false_rate):
    """Detection of a noncoherent sum of all symbols at the known position, one test per position."""
    per_position = 1.0 - (1.0 - false_rate) ** (1.0 / positions)
    level = stats.gamma.isf(per_position, symbols)
    snr = 10 ** (snr_db / 10)
    return stats.ncx2.sf(2 * level, 2 * symbols, 2 * symbols * snr)


def search(rng, trials, positions, passes, snr_db, leak, thr, table, scale=200.0):
    """Searches that cross under the Threshold and Decision rules, with the signal at one position."""
    sums = np.zeros((trials, positions), dtype=np.int64)
    crossed = np.zeros(trials, dtype=bool)
    floors = []
    recip = int(round(2**24 / positions))
    for number in range(1, passes + 1):
        noise = (rng.standard_normal((trials, positions)) + 1j * rng.standard_normal((trials, positions))) / np.sqrt(2)
        if snr_db is not None:
            noise[:, positions // 2] += np.sqrt(10 ** (snr_db / 10)) * np.exp(2j * np.pi * rng.random(trials))
        power = np.minimum(np.floor(np.abs(noise) ** 2 * scale), MAG_MAX).astype(np.int64)
        sums = power if number == 1 else np.minimum(sums - (sums >> leak) + power, ESUM_MAX)
        clipped = np.minimum(sums, 16 * floors[-2][:, None]) if number >= 3 else sums
        floor = np.maximum((clipped.sum(axis=1) * recip) >> 24, 4)
        if number >= 2:
            limit = (floors[-1] * (thr * table[min(number, 63)])) >> 18
            crossed |= sums.max(axis=1) > limit
        floors.append(floor)
    return crossed.mean()


def main():
    parser = argparse.ArgumentParser(description="Search detector figures")
    parser.add_argument("--trials", type=int, default=2000)
    parser.add_argument("--positions", type=int, default=1016)
    parser.add_argument("--passes", type=int, default=31)
    parser.add_argument("--leak", type=int, default=5)
    parser.add_argument("--thr", type=int, default=256)
    args = parser.parse_args()

    for taps in ([1], [1, 2, 1]):
        mean, worst = filter_loss(taps)
        print("filter %-9s loss against the pulse: %.2f dB mean, %.2f dB worst" % (taps, mean, worst), flush=True)
    for snr_db in (0.0, -0.4, -0.9):
        print("ideal bound at %4.1f dB per symbol, 32 symbols, 1%% false: %.1f%%"
              % (snr_db, 100 * ideal_bound(snr_db, 32, args.positions, 0.01)), flush=True)

    table = {n: gen_acq_tables.thr_factor(args.leak, n) for n in range(2, 64)}
    rng = np.random.default_rng(1)
    for label, snr_db in (("noise only", None), ("0 dB", 0.0), ("-0.4 dB", -0.4), ("-0.9 dB", -0.9)):
        rate = search(rng, args.trials, args.positions, args.passes, snr_db, args.leak, args.thr, table)
        print("%-10s per-symbol SNR: %5.2f%% of %d searches cross" % (label, 100 * rate, args.trials), flush=True)


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Detection and false-acquisition rates of the search detector by Monte Carlo."""

import argparse

import numpy as np


def acquire(rng, snr, threshold, positions, passes, leak, window, confirm):
    """One search over noise, with the signal energy at one position when snr is above zero."""
    decay = 1.0 - 2.0 ** -leak
    sums = np.zeros(positions)
    weight = 0.0
    previous_mean = 0.0
    previous_weight = 1.0
    count = 0
    last = None
    for number in range(passes):
        power = rng.exponential(1.0, positions)
        if snr > 0:
            sample = np.sqrt(snr) + (rng.normal() + 1j * rng.normal()) / np.sqrt(2)
            power[positions // 2] = abs(sample) ** 2
        sums = power if number == 0 else sums * decay + power
        weight = 1.0 if number == 0 else weight * decay + 1.0
        windowed = np.convolve(sums, np.ones(window), "same")
        if number >= 1:
            limit = threshold * window * previous_mean * weight / previous_weight
            crossing = np.flatnonzero(windowed > limit)
            if crossing.size:
                position = crossing[np.argmax(windowed[crossing])]
                count = count + 1 if last is not None and abs(position - last) <= 1 else 1
                last = position
            else:
                count = 0
                last = None
            if count >= confirm:
                return True
        previous_mean = sums.mean()
        previous_weight = weight
    return False


def main():
    parser = argparse.ArgumentParser(description="Search detector rates by Monte Carlo")
    parser.add_argument("--trials", type=int, default=200)
    parser.add_argument("--threshold", type=float, default=2.0)
    parser.add_argument("--positions", type=int, default=1016)
    parser.add_argument("--passes", type=int, default=31)
    args = parser.parse_args()
    rng = np.random.default_rng(1)
    for label, snr_db in (("noise only", None), ("-3 dB", -3.0), ("0 dB", 0.0), ("6 dB", 6.0)):
        snr = 0.0 if snr_db is None else 10 ** (snr_db / 10)
        hits = sum(acquire(rng, snr, args.threshold, args.positions, args.passes, 3, 4, 3)
                   for _ in range(args.trials))
        print("%-10s per-symbol SNR: %5.1f%% of %d searches acquire" % (label, 100.0 * hits / args.trials,
                                                                        args.trials), flush=True)


if __name__ == "__main__":
    main()

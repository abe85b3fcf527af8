#!/usr/bin/env python3
"""Search detector calculations."""

import argparse
import os
import sys

import numpy as np
from scipy import signal, stats

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "scripts"))

import gen_acq_tables  # noqa: E402
import trn_gen  # noqa: E402

MAG_MAX = 2**20 - 1
ESUM_MAX = 2**28 - 1


# Ideal noncoherent detector

def symbol_template(code, spread):
    """One preamble symbol on the sample grid, pulse included, and the offset of its first sample."""
    first = -trn_gen.PULSE_SPAN - 1
    last = 2 * spread * (len(code) - 1) + trn_gen.PULSE_SPAN + 1
    grid = np.arange(first, last + 1)
    template = np.zeros(len(grid))
    for chip, value in enumerate(code):
        if value:
            template += value * trn_gen.raised_cosine(grid - 2 * spread * chip)
    return template / np.sqrt(np.sum(template ** 2)), first


def window_threshold(symbols, positions, false_rate):
    """Threshold on the normalised sum of one position for a false-alarm rate per window.

    On noise alone the sum of ``symbols`` squared magnitudes, each normalised to the noise
    variance, is Gamma(symbols, 1). Positions are taken as independent, which slightly
    overstates the false-alarm rate of neighbouring positions and so lowers the bound.
    """
    per_position = -np.expm1(np.log1p(-false_rate) / positions)
    return float(stats.gamma.isf(per_position, symbols))


def coherent_shift(period, cfo_symbols, nco_lead=768):
    """Symbols from the detected peak to the peak of coherent pass 0.

    This is the smallest integer m for which m*P - P/4 reaches (N + 2)*P + TRN_NCO_LEAD.
    """
    return -(-((cfo_symbols + 2) * period + nco_lead + period // 4) // period)


def usable_symbols(preamble, period, cfo_symbols):
    """Preamble symbols that a detection may use and still leave coherent pass 0 in the preamble.

    A detection at the end of search pass n has its peak in symbol n - 1 (or n when the frame
    starts within 2*S samples of the arm), and coherent pass 0 holds the symbol m later.
    """
    return preamble - coherent_shift(period, cfo_symbols)


class IdealBound:
    """Ideal noncoherent detector run on the frames and noise windows of a measurement.

    It knows the pulse, the code and the noise variance. It sums the squared correlation of
    every preamble symbol at every position of the symbol, so a window is ``P`` positions.
    A frame counts as detected when a position within one sample of its true delay crosses.
    """

    def __init__(self):
        self.config = None
        self.frame_signal = []
        self.frame_noise = []
        self.window_peaks = []

    def _configure(self, truth):
        config = (tuple(truth["code"]), truth["S"], truth["preamble"], truth["P"])
        if self.config is None:
            self.config = config
            self.template, self.first = symbol_template(truth["code"], truth["S"])
        elif config != self.config:
            raise ValueError("the ideal bound needs one frame configuration per measurement")

    def _correlate(self, samples, position, noise_rms):
        _, _, symbols, period = self.config
        pad = len(self.template)
        padded = np.concatenate([np.zeros(pad, dtype=np.complex128), samples,
                                 np.zeros(pad, dtype=np.complex128)])
        values = np.empty(symbols, dtype=np.complex128)
        for number in range(symbols):
            start = pad + position + number * period + self.first
            values[number] = np.dot(padded[start:start + len(self.template)], self.template)
        return values / noise_rms

    def add_frame(self, samples, clean, truth):
        """Correlations at the three positions around the true delay, signal and noise apart."""
        if truth.get("ppm", 0.0) != 0.0 or len(truth["paths"]) != 1:
            raise ValueError("the ideal bound supports one path and no carrier offset")
        self._configure(truth)
        centre = int(round(truth["delay"]))
        clean = np.concatenate([clean, np.zeros(len(samples) - len(clean))])
        noise = samples - clean
        self.frame_signal.append([self._correlate(clean, d, truth["noise_rms"]) for d in (centre - 1, centre,
                                                                                          centre + 1)])
        self.frame_noise.append([self._correlate(noise, d, truth["noise_rms"]) for d in (centre - 1, centre,
                                                                                         centre + 1)])

    def add_window(self, samples, truth):
        """Largest normalised sum over the ``P`` positions of a noise-only window."""
        if self.config is None:
            raise ValueError("the ideal bound needs a frame before the noise windows")
        _, _, symbols, period = self.config
        needed = symbols * period + len(self.template)
        if len(samples) < needed:
            raise ValueError("noise window of %d samples is shorter than %d" % (len(samples), needed))
        correlation = signal.fftconvolve(samples[:needed], self.template[::-1], mode="valid")
        power = np.abs(correlation[:symbols * period] / truth["noise_rms"]) ** 2
        prefix = np.cumsum(power.reshape(symbols, period), axis=0)
        self.window_peaks.append(np.max(prefix, axis=1))

    def threshold(self, false_rate, symbols=None):
        _, _, preamble, period = self.config
        return window_threshold(symbols or preamble, period, false_rate)

    def detected(self, false_rate, loss_db=0.0, symbols=None):
        """Frames detected at a false-alarm rate per window, with the signal lowered by loss_db.

        With ``symbols`` the detector sums only the first symbols of the preamble.
        """
        count = symbols or self.config[2]
        gain = 10 ** (-loss_db / 20)
        values = gain * np.array(self.frame_signal)[:, :, :count] + np.array(self.frame_noise)[:, :, :count]
        sums = np.sum(np.abs(values) ** 2, axis=2)
        return int(np.sum(np.max(sums, axis=1) > self.threshold(false_rate, count)))

    def false_alarms(self, false_rate, symbols=None):
        count = symbols or self.config[2]
        peaks = np.array([peak[count - 1] for peak in self.window_peaks])
        return int(np.sum(peaks > self.threshold(false_rate, count)))

    def loss(self, false_rate, detected, symbols=None):
        """Smallest signal loss in dB at which the ideal detector detects no more than ``detected`` frames.

        Returns the loss and whether it is only a lower limit (when ``detected`` is zero).
        """
        if self.detected(false_rate, 0.0, symbols) <= detected:
            return 0.0, False
        for step in range(1, 3001):
            loss_db = 0.01 * step
            if self.detected(false_rate, loss_db, symbols) <= detected:
                return loss_db, detected == 0
        raise ValueError("no loss up to 30 dB matches %d detections" % detected)


def pulse_filter_loss(taps, phases=1000):
    """Loss in dB against a filter matched to the whole pulse, by sample phase of the pulse centre.

    The taps run over adjacent outputs of the code filter, whose noise is white from one sample
    to the next. Each phase takes the best alignment of the taps. Returns the mean loss in dB,
    the loss of the mean SNR, the worst loss and the loss with a sample on the centre.
    """
    taps = np.asarray(taps, dtype=np.float64)
    grid = np.arange(-trn_gen.PULSE_SPAN - 4, trn_gen.PULSE_SPAN + 5)
    losses = []
    for phase in np.arange(phases) / phases:
        pulse = trn_gen.raised_cosine(grid - phase)
        energy = np.sum(pulse ** 2)
        gains = np.correlate(pulse, taps, mode="valid") ** 2 / np.sum(taps ** 2)
        losses.append(10 * np.log10(energy / np.max(gains)))
    losses = np.array(losses)
    return (float(np.mean(losses)), float(-10 * np.log10(np.mean(10 ** (-losses / 10)))), float(np.max(losses)),
            float(losses[0]))


def analytic_detection(snr_db, symbols, positions, false_rate):
    """Detection probability of the ideal detector at a per-symbol SNR, exact pulse timing."""
    threshold = window_threshold(symbols, positions, false_rate)
    snr = 10 ** (snr_db / 10)
    return float(stats.ncx2.sf(2 * threshold, 2 * symbols, 2 * symbols * snr))


# Search detector by Monte Carlo

def search(rng, trials, positions, passes, snr_db, leak, thr, confirm, table, scale=200.0):
    """Searches that detect under the Threshold and Decision rules, with the signal at one position."""
    sums = np.zeros((trials, positions), dtype=np.int64)
    first = np.zeros(trials, dtype=np.int64)
    count = np.zeros(trials, dtype=np.int64)
    last = np.zeros(trials, dtype=np.int64)
    floors = []
    recip = int(round(2**24 / positions))
    for number in range(1, passes + 1):
        noise = (rng.standard_normal((trials, positions)) + 1j * rng.standard_normal((trials, positions))) / np.sqrt(2)
        if snr_db is not None:
            noise[:, positions // 2] += np.sqrt(10 ** (snr_db / 10)) * np.exp(2j * np.pi * rng.random(trials))
        power = np.minimum(np.floor(np.abs(noise) ** 2 * scale), MAG_MAX).astype(np.int64)
        sums = power if number == 1 else np.minimum(sums - (sums >> leak) + power, ESUM_MAX)
        clipped = np.minimum(sums, 16 * floors[-2][:, None]) if number >= 3 else sums
        floor = np.maximum((clipped.sum(axis=1) * recip) >> 24, 64)
        if number >= 2:
            limit = (floors[-1] * (thr * table[min(number, 63)])) >> 18
            position = sums.argmax(axis=1)
            crossing = sums.max(axis=1) > limit
            step = (position - last) % positions
            near = (step <= 1) | (step == positions - 1)
            count = np.where(crossing, np.where((count > 0) & near, count + 1, 1), 0)
            last = np.where(crossing, position, last)
            first[(count >= confirm + 1) & (first == 0)] = number
        floors.append(floor)
    return first


def main():
    parser = argparse.ArgumentParser(description="Search detector figures")
    parser.add_argument("--search", action="store_true", help="run the search detector by Monte Carlo")
    parser.add_argument("--trials", type=int, default=2000)
    parser.add_argument("--positions", type=int, default=1016)
    parser.add_argument("--passes", type=int, default=31)
    parser.add_argument("--leak", type=int, default=5)
    parser.add_argument("--thr", type=int, default=256)
    parser.add_argument("--confirm", type=int, default=1)
    parser.add_argument("--deadline", type=int, default=20)
    parser.add_argument("--symbols", type=int, default=32)
    parser.add_argument("--false-rate", type=float, default=0.01)
    args = parser.parse_args()

    if args.search:
        table = {n: gen_acq_tables.thr_factor(args.leak, n) for n in range(2, 64)}
        rng = np.random.default_rng(1)
        for label, snr_db in (("noise only", None), ("0 dB", 0.0), ("-0.4 dB", -0.4), ("-0.9 dB", -0.9)):
            first = search(rng, args.trials, args.positions, args.passes, snr_db, args.leak, args.thr, args.confirm,
                           table)
            print("%-10s per-symbol SNR: %5.2f%% of %d searches detect, %5.2f%% by pass %d"
                  % (label, 100 * np.mean(first > 0), args.trials, 100 * np.mean((first > 0) & (first <= args.deadline)),
                     args.deadline), flush=True)
        return 0

    print("pulse energy on the sample grid %.3f" % trn_gen.pulse_energy(0.0), flush=True)
    for label, taps in (("code only", [1]), ("pulse filter 1, 2, 1", [1, 2, 1])):
        mean, of_mean, worst, centred = pulse_filter_loss(taps)
        print("%-20s loss against the whole pulse: mean %.2f dB (%.2f dB of the mean SNR), worst %.2f dB, "
              "centred %.2f dB" % (label, mean, of_mean, worst, centred), flush=True)
    threshold = window_threshold(args.symbols, args.positions, args.false_rate)
    print("ideal detector: %d symbols, %d positions, %.2f%% false alarms per window, threshold %.2f"
          % (args.symbols, args.positions, 100 * args.false_rate, threshold), flush=True)
    for snr_db in (-3.0, -2.0, -1.0, -0.9, -0.4, 0.0, 1.0, 2.0, 3.0):
        print("per-symbol SNR %+5.1f dB: detection %5.1f%%"
              % (snr_db, 100 * analytic_detection(snr_db, args.symbols, args.positions, args.false_rate)),
              flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Soft pairs for the Viterbi decoder testbench."""

import os
import sys

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(ROOT, "dv", "gen"))

import trn_gen  # noqa: E402

FINGERS = 8
SOFT_SHIFT = 3
SAMPLE_LEVEL = 24.0
EBN0_POINTS = (0.0, 2.0, 4.0, 6.0)
CLEAN_EBN0 = 60.0

# Test numbers, in the order the testbench prints them
TESTS = ("lengths", "noise", "bursts", "clean", "late_end", "early_end", "spacing", "stop", "restart", "reset")

# End step timing: at the start, one cycle after the length octet has left the
# decoder, or in the last cycle before the pair of step 79
END_AT_START = 0
END_AFTER_LENGTH = 1
END_LATEST = 2


def bit_length(value):
    return int(value).bit_length()


def combiner_soft(coded, burst_code, ebn0_db, rng):
    """Soft values as the payload combiner makes them: eight fingers of a
    random channel, 8-bit weights, 8-bit samples in complex noise, the exact
    complex sum over the burst and the shift of the soft-bit rule."""
    burst = 1 << burst_code
    taps = (rng.normal(size=FINGERS) + 1j * rng.normal(size=FINGERS)) * np.exp(-np.arange(FINGERS) / 3.0)
    taps[2] += 2.0 * np.exp(2j * np.pi * rng.random())
    taps /= np.max(np.abs(np.concatenate([taps.real, taps.imag])))
    weights = np.round(taps.real * 127) + 1j * np.round(taps.imag * 127)
    energy = int(np.sum(weights.real ** 2 + weights.imag ** 2))
    shift = SOFT_SHIFT + ((burst_code + bit_length(energy)) >> 1)

    # Noise from Eb/N0: two coded bits per input bit, burst pulses per coded bit
    signal = SAMPLE_LEVEL * taps
    bit_energy = 2 * burst * np.sum(np.abs(signal) ** 2)
    sigma = np.sqrt(bit_energy / 10 ** (ebn0_db / 10) / 2)
    sign = 1.0 - 2.0 * np.repeat(np.asarray(coded, dtype=np.float64), burst)
    received = sign[:, None] * signal[None, :]
    received = received + sigma * (rng.normal(size=received.shape) + 1j * rng.normal(size=received.shape))
    y_re = np.clip(np.round(received.real), -128, 127).astype(np.int64)
    y_im = np.clip(np.round(received.imag), -128, 127).astype(np.int64)
    products = y_re * weights.real.astype(np.int64) + y_im * weights.imag.astype(np.int64)
    sums = products.sum(axis=1).reshape(-1, burst).sum(axis=1)
    return [int(v) for v in np.clip(sums >> shift, -8, 7)]


def decode_entry(test, length, burst_code, ebn0_db, rng, end_mode=END_AFTER_LENGTH, spacing=0, stop_step=-1,
                 break_step=-1):
    """One decode: header and soft pairs. Spacing 0 means random spacing."""
    data = [int(v) for v in rng.integers(0, 256, length)]
    octets = trn_gen.payload_octets(data)
    coded = trn_gen.payload_coded_bits(octets)
    end_step = 8 * (length + 3) + 5
    needed = max(end_step, 63) + 1
    extra = needed + 48 - len(coded) // 2
    coded = coded + [int(v) for v in rng.integers(0, 2, 2 * extra)]
    soft = combiner_soft(coded, burst_code, ebn0_db, rng)
    bits = [(octet >> (7 - b)) & 1 for octet in octets for b in range(8)]
    header = "%d %d %d %d %d %d %d %d %d %d" % (TESTS.index(test), length, end_step, burst_code,
                                                 int(round(10 * ebn0_db)), end_mode, spacing, stop_step,
                                                 break_step, len(soft) // 2)
    lines = [header]
    lines += ["%d %d" % (soft[2 * t], soft[2 * t + 1]) for t in range(len(soft) // 2)]
    lines.append(" ".join(str(b) for b in bits))
    return lines


def main():
    path = sys.argv[1]
    seed = int(sys.argv[2])
    rng = np.random.default_rng(1000 + seed)
    lines = []

    def add(*args, **kwargs):
        lines.extend(decode_entry(*args, rng=rng, **kwargs))

    # Every length from 0 to 127 on seed 1, random lengths on the others
    lengths = range(128) if seed == 1 else [int(v) for v in rng.integers(0, 128, 48)]
    for length in lengths:
        add("lengths", length, int(rng.integers(0, 5)), float(rng.choice(EBN0_POINTS)),
            end_mode=int(rng.choice([END_AT_START, END_AFTER_LENGTH, END_LATEST])))

    # Each Eb/N0 point with each burst length
    for ebn0 in EBN0_POINTS:
        for burst_code in range(5):
            add("noise", int(rng.integers(0, 128)), burst_code, ebn0)
    for burst_code in range(5):
        add("bursts", 127, burst_code, 3.0)
    for length in (0, 1, 4, 5, 6, 7, 126, 127):
        add("clean", length, int(rng.integers(0, 5)), CLEAN_EBN0)

    # End step at its latest and at the start, for payloads around block 1
    for length in (0, 2, 4, 5, 6, 7, 8, 9, 40, 127):
        add("late_end", length, 0, 2.0, end_mode=END_LATEST)
        add("early_end", length, 0, 2.0, end_mode=END_AT_START)

    # Pairs at the closest spacing
    for length in (0, 6, 127):
        add("spacing", length, 0, 4.0, spacing=8)

    # Stop in mid-decode, and a start while a decode runs
    for length, stop in ((127, 20), (127, 64), (127, 300), (3, 70), (60, 520)):
        add("stop", length, 1, 4.0, stop_step=stop)
        add("stop", int(rng.integers(0, 128)), 1, 4.0)
    for length, restart in ((127, 50), (20, 100)):
        add("restart", length, 2, 4.0, break_step=restart)
        add("restart", int(rng.integers(0, 128)), 2, 4.0)

    # Reset in mid-decode, then a start in the first cycle after it
    for length, reset in ((127, 70), (30, 200)):
        add("reset", length, 3, 4.0, break_step=reset)
        add("reset", int(rng.integers(0, 128)), 3, 4.0)

    with open(path, "w") as handle:
        handle.write("%d\n" % sum(1 for line in lines if len(line.split()) == 10))
        handle.write("\n".join(lines) + "\n")
    print("vit: %d decodes written to %s" % (sum(1 for line in lines if len(line.split()) == 10), path))


if __name__ == "__main__":
    sys.exit(main())

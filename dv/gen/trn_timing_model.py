#!/usr/bin/env python3
"""Floating-point model of the preamble first-path timing."""

import numpy as np

SAMPLES_PER_CHIP = 2
GAP_SAMPLES = 1024
CARRIER_PER_SAMPLE = 8.0


def field(regs, addr, default, lsb, width):
    return (regs.get(addr, default) >> lsb) & ((1 << width) - 1)


def coherent_cir(analog, truth, symbols):
    """Average the matched filter over the last committed symbols, drift followed by whole samples."""
    length = truth["L"]
    spread = truth["S"]
    period = truth["P"]
    drift = 1.0 + truth["ppm"] * 1e-6
    sequence = [1] * truth["preamble"] + list(truth["sfd"])
    plus = [k for k, value in enumerate(sequence) if value == 1]
    used = plus[-symbols:] if symbols > 0 else plus
    kernel = np.zeros(2 * spread * (length - 1) + 1)
    for j, chip in enumerate(truth["code"]):
        kernel[2 * spread * (length - 1 - j)] = chip
    span = len(kernel) - 1
    rotation = 2 * np.pi * truth["ppm"] * 1e-6 * CARRIER_PER_SAMPLE
    analog = analog * np.exp(-1j * rotation * np.arange(len(analog)))

    def position(symbol):
        last_chip = symbol * length * spread + (length - 1) * spread
        return truth["delay"] + SAMPLES_PER_CHIP * last_chip / drift

    def base(symbol):
        return int(np.floor(position(symbol) + 0.5)) - period // 4

    # Sum whole-sample aligned symbols, and keep the mean of what the
    # alignment left over, so that the drift is followed exactly
    cir = np.zeros(period, dtype=np.complex128)
    left_over = []
    for symbol in used:
        start = base(symbol)
        if start - span < 0 or start + period > len(analog):
            return None, None, None
        window = analog[start - span:start + period]
        cir += np.convolve(window, kernel, mode="valid")[:period]
        left_over.append(position(symbol) - start)
    last_sfd = len(sequence) - 1
    reference = base(last_sfd) + (position(last_sfd) - base(last_sfd)) - float(np.mean(left_over))
    return cir / max(len(used), 1), reference, base(last_sfd)


def first_path(cir, regs):
    """Leading-edge search of the first-path specification on the exact magnitude |I + jQ|."""
    return search(np.abs(cir), regs)


def search(magnitude, regs):
    """Peak, noise mean, threshold, leading edge, first-path tap and fraction of one CIR."""
    period = len(magnitude)
    noise_mult = field(regs, 0x078, 0x00404040, 0, 8) / 16.0
    peak_frac = field(regs, 0x078, 0x00404040, 8, 8) / 256.0
    back = min(field(regs, 0x078, 0x00404040, 16, 10), period - 1)
    offset = field(regs, 0x07C, 0x00060100, 0, 10)
    window = 1 << min(field(regs, 0x07C, 0x00060100, 16, 4), 10)

    peak = int(np.argmax(magnitude))
    noise_taps = (peak + offset + np.arange(window)) % period
    noise_mean = float(np.mean(magnitude[noise_taps]))
    threshold = max(noise_mult * noise_mean, peak_frac * magnitude[peak])

    def m(t):
        return magnitude[t % period]

    # Search back from the peak, then walk to the first local maximum
    edge = peak
    for t in range(peak - back, peak):
        if m(t) > threshold:
            edge = t
            break
    tap = edge
    while m(tap) < m(tap + 1):
        tap += 1

    # Fit the parabola through the lobe
    a, b, c = m(tap - 1), m(tap), m(tap + 1)
    denominator = 2 * b - a - c
    fraction = 0.0 if denominator <= 0 else float(np.clip((c - a) / (2 * denominator), -0.5, 0.5))
    return {"peak": peak, "noise_mean": noise_mean, "threshold": float(threshold), "edge": edge, "tap": tap,
            "fraction": fraction, "position": tap + fraction}


def marker_detail(analog, truth, symbols, regs):
    """Ranging marker in samples from the segment start with the search values, or None without a CIR."""
    cir, reference, origin = coherent_cir(analog, truth, symbols)
    if cir is None:
        return None
    detail = first_path(cir, regs)
    detail["cir"] = cir
    detail["origin"] = origin
    detail["drift"] = reference - origin
    detail["marker"] = reference + detail["position"] + 2 * truth["S"] + GAP_SAMPLES
    return detail


def marker_estimate(analog, truth, symbols, regs):
    """Ranging marker in samples from the segment start, or None when the CIR cannot be formed."""
    detail = marker_detail(analog, truth, symbols, regs)
    return None if detail is None else detail["marker"]

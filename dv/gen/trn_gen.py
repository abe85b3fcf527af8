#!/usr/bin/env python3
"""Trnava-UWB frame generator."""

import argparse
import copy
import json
import os
import sys

import numpy as np
from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

CHIP_RATE = 499.2e6
SAMPLE_RATE = 2 * CHIP_RATE
CARRIER = 7.9872e9
SPEED_OF_LIGHT = 299792458.0
SAMPLES_PER_CHIP = 2
GAP_CHIPS = 512
STS_SPACING = 8
PULSE_ROLLOFF = 0.5
PULSE_SPAN = 16
STIM_SCALE = 256
STIM_LIMIT = 32767

TERN_BITS = {0: 0b00, 1: 0b01, -1: 0b11}


# Pulse and codes

def raised_cosine(t):
    """Raised-cosine pulse of one chip period (two samples), peak one at t = 0."""
    x = np.asarray(t, dtype=np.float64) / SAMPLES_PER_CHIP
    denominator = 1.0 - (2.0 * PULSE_ROLLOFF * x) ** 2
    singular = np.abs(denominator) < 1e-9
    safe = np.where(singular, 1.0, denominator)
    value = np.sinc(x) * np.cos(np.pi * PULSE_ROLLOFF * x) / safe
    limit = (np.pi / 4) * np.sinc(1.0 / (2.0 * PULSE_ROLLOFF))
    value = np.where(singular, limit, value)
    return np.where(np.abs(t) <= PULSE_SPAN, value, 0.0)


def m_sequence(length):
    """Binary maximal-length sequence as +1/-1 chips for length 15, 31, 63 or 127."""
    taps = {15: (4, 3), 31: (5, 3), 63: (6, 5), 127: (7, 6)}
    order, second = taps[length]
    state = [1] * order
    chips = []
    for _ in range(length):
        chips.append(1 if state[-1] else -1)
        feedback = state[order - 1] ^ state[second - 1]
        state = [feedback] + state[:-1]
    return chips


def make_code(spec, rng):
    """Ternary code from a case entry: a list, an m-sequence or a seeded random code."""
    if isinstance(spec, list):
        return [int(c) for c in spec]
    kind = spec.get("kind", "mseq")
    length = int(spec["length"])
    if kind == "mseq":
        return m_sequence(length)
    if kind == "random":
        zero_fraction = float(spec.get("zeros", 0.25))
        code = rng.choice([-1, 1], size=length)
        code[rng.random(length) < zero_fraction] = 0
        if not np.any(code):
            code[0] = 1
        return [int(c) for c in code]
    raise ValueError("unknown code kind " + kind)


# STS polarities and payload bits

def sts_polarities(key, counter, blocks, counter_offset=0):
    """Pulse polarities of the STS, +1 for a bit of one and -1 for a bit of zero."""
    cipher = Cipher(algorithms.AES(bytes(key)), modes.ECB())
    encryptor = cipher.encryptor()
    start = int.from_bytes(bytes(counter), "big") + int(counter_offset)
    polarity = []
    for block in range(blocks):
        plain = ((start + block) % (1 << 128)).to_bytes(16, "big")
        cipher_block = encryptor.update(plain)
        for i in range(128):
            bit = (cipher_block[i // 8] >> (7 - (i % 8))) & 1
            polarity.append(1 if bit else -1)
    return polarity


def crc16_ccitt(octets):
    crc = 0xFFFF
    for octet in octets:
        crc ^= octet << 8
        for _ in range(8):
            crc = ((crc << 1) ^ 0x1021) if crc & 0x8000 else (crc << 1)
            crc &= 0xFFFF
    return crc


PAYLOAD_LENGTH_MAX = 127
PAYLOAD_BURSTS = (1, 2, 4, 8, 16)
TAIL_BITS = 6


def payload_data(spec, rng):
    """Data octets of a payload entry: a list, or a count of random octets."""
    if isinstance(spec, list):
        return [int(v) & 0xFF for v in spec]
    return [int(v) for v in rng.integers(0, 256, int(spec))]


def payload_octets(data, length_octet=None, crc_error=0):
    """Octets as sent: length, data and CRC, high CRC octet first.

    A length_octet replaces the length that data implies, and crc_error is
    XORed into the CRC, so that the receiver finds a mismatch.
    """
    length = len(data) if length_octet is None else int(length_octet) & 0xFF
    octets = [length] + list(data)
    crc = crc16_ccitt(octets) ^ (int(crc_error) & 0xFFFF)
    return octets + [crc >> 8, crc & 0xFF]


def convolve_bits(bits):
    """K = 7, rate 1/2 code (133, 171 octal) from the all-zero state, a[t] first."""
    register = 0
    coded = []
    for bit in bits:
        register = ((register >> 1) | (bit << 6)) & 0x7F
        coded.append(bin(register & 0o133).count("1") & 1)
        coded.append(bin(register & 0o171).count("1") & 1)
    return coded


def payload_coded_bits(octets):
    """Coded bits of the sent octets, most significant bit first, with the six tail bits."""
    bits = []
    for octet in octets:
        bits += [(octet >> (7 - b)) & 1 for b in range(8)]
    bits += [0] * TAIL_BITS
    return convolve_bits(bits)


# Frame layout in chips

def frame_pulses(frame, rng):
    """Chip positions and polarities of every pulse of one frame, and the marker chip."""
    code = make_code(frame["code"], rng)
    length = len(code)
    spread = int(frame.get("S", 4))
    symbol_chips = length * spread
    preamble = int(frame["preamble"])
    sfd = [int(v) for v in frame.get("sfd", [0, 1, 0, -1, 1, 0, 0, -1])]
    code_chips = np.arange(length) * spread
    code_array = np.array(code, dtype=np.float64)

    chips = []
    polarity = []

    # Preamble and SFD symbols
    symbols = [1] * preamble + sfd + [int(v) for v in frame.get("post", [])]
    pulses = 0
    preamble_pulses = 0
    for number, value in enumerate(symbols):
        if value == 0:
            continue
        chips.append(number * symbol_chips + code_chips)
        polarity.append(value * code_array)
        pulses += length
        if number < preamble:
            preamble_pulses = pulses

    marker_chip = len(symbols) * symbol_chips + GAP_CHIPS

    # STS pulses, sent under the transmitter's counter
    blocks = int(frame.get("sts_blocks", 0))
    if blocks:
        sts = sts_polarities(frame["key"], frame["counter"], blocks, frame.get("counter_offset", 0))
        chips.append(marker_chip + STS_SPACING * np.arange(len(sts)))
        polarity.append(np.array(sts, dtype=np.float64))

    # Payload bursts after the second gap
    end_chip = marker_chip + STS_SPACING * 128 * blocks
    payload = None
    if frame.get("payload") is not None and blocks:
        burst = int(frame.get("burst", 1))
        if burst not in PAYLOAD_BURSTS:
            raise ValueError("burst must be one of %s" % (PAYLOAD_BURSTS,))
        data = payload_data(frame["payload"], rng)
        octets = payload_octets(data, frame.get("length_octet"), frame.get("crc_error", 0))
        coded = payload_coded_bits(octets)
        start = end_chip + GAP_CHIPS
        pulse = np.arange(len(coded) * burst)
        chips.append(start + STS_SPACING * pulse)
        bits = np.repeat(np.array(coded), burst)
        polarity.append(np.where(bits == 0, 1.0, -1.0))
        end_chip = start + STS_SPACING * len(pulse)
        payload = {"data": data, "length_octet": octets[0], "crc": (octets[-2] << 8) | octets[-1],
                   "crc_ok": not frame.get("crc_error", 0), "burst": burst, "start_chip": int(start),
                   "coded_bits": len(coded)}

    chips = np.concatenate(chips)
    polarity = np.concatenate(polarity)

    # Scale every pulse from one preamble symbol on
    if "level_symbol" in frame:
        later = chips >= int(frame["level_symbol"]) * symbol_chips
        polarity[later] *= float(frame.get("level_ratio", 1.0))

    layout = {
        "code": code,
        "L": length,
        "S": spread,
        "P": 2 * symbol_chips,
        "sfd": sfd,
        "marker_chip": int(marker_chip),
        "end_chip": int(end_chip),
        "nonzero": int(np.count_nonzero(code_array)),
        "preamble_pulses": preamble_pulses,
        "shr_pulses": pulses,
        "payload": payload,
    }
    return chips, polarity, layout


# Channel

def channel_paths(spec, rng):
    """Path delays in samples (first path at zero) and complex gains."""
    if spec is None:
        return np.array([0.0]), np.array([1.0 + 0j])
    if "paths" in spec:
        delays = np.array([float(p[0]) for p in spec["paths"]])
        gains = np.array([float(p[1]) * np.exp(1j * np.deg2rad(float(p[2]) if len(p) > 2 else 0.0))
                          for p in spec["paths"]])
        return delays - delays.min(), gains
    count = int(spec.get("count", 5))
    decay = float(spec.get("decay", 8.0))
    first_db = float(spec.get("first_db", -3.0))
    span = spec.get("excess", [2.0, 30.0])
    excess = np.sort(rng.uniform(span[0], span[1], count))
    power = 10 ** (first_db / 10) * np.exp(-excess / decay)
    rayleigh = (rng.normal(size=count) + 1j * rng.normal(size=count)) / np.sqrt(2)
    delays = np.concatenate([[0.0], excess])
    gains = np.concatenate([[np.exp(2j * np.pi * rng.random())], np.sqrt(power) * rayleigh])
    return delays, gains


def pulse_energy(offset):
    grid = np.arange(-PULSE_SPAN - 2, PULSE_SPAN + 3) - offset
    return float(np.sum(raised_cosine(grid) ** 2))


def render(chips, polarity, delays, gains, start, ppm, length, phase0, residual=None):
    """Received baseband samples of the pulses, with carrier offset and clock drift.

    A residual is a (sample, hz) pair: from that sample on, the carrier offset
    grows by hz, phase-continuously, while the sample clock keeps its drift.
    """
    out = np.zeros(length, dtype=np.complex128)
    drift = 1.0 + ppm * 1e-6
    centres = start + SAMPLES_PER_CHIP * chips / drift
    offsets = np.arange(-PULSE_SPAN - 1, PULSE_SPAN + 2)
    for delay, gain in zip(delays, gains):
        position = centres + delay
        base = np.floor(position).astype(np.int64)
        for offset in offsets:
            index = base + offset
            keep = (index >= 0) & (index < length)
            value = polarity[keep] * raised_cosine(index[keep] - position[keep])
            np.add.at(out, index[keep], gain * value)
    rotation = 2 * np.pi * ppm * 1e-6 * CARRIER / SAMPLE_RATE
    phase = phase0 + rotation * (np.arange(length) - start)
    if residual is not None:
        step_sample, step_hz = residual
        after = np.maximum(np.arange(length) - step_sample, 0.0)
        phase = phase + 2 * np.pi * step_hz / SAMPLE_RATE * after
    return out * np.exp(1j * phase)


# Segment of one attempt

def build_segment(seg, seed, parts=None):
    """Analog samples of one attempt window and the truth that goes with them.

    When parts is a dict, it receives the noise-free signal under "signal".
    """
    rng = np.random.default_rng(seed)
    delay = float(seg.get("delay", 0.0))
    noise_rms = float(seg.get("noise_rms", 0.0))
    frame = seg.get("frame")
    truth = {"seed": seed, "delay": delay}

    if frame is None:
        length = int(seg["length"])
        samples = np.zeros(length, dtype=np.complex128)
        truth["frame"] = False
        if parts is not None:
            parts["signal"] = samples.copy()
    else:
        chips, polarity, layout = frame_pulses(frame, rng)
        ppm = float(frame.get("ppm", 0.0))
        delays, gains = channel_paths(frame.get("channel"), rng)
        strongest = int(np.argmax(np.abs(gains)))
        tail = int(seg.get("tail", 3 * layout["P"]))
        length = int(np.ceil(delay + SAMPLES_PER_CHIP * layout["end_chip"] * 1.001)) + tail

        # Next frame of the round, placed after the last pulse of this one
        follow = seg.get("next")
        if follow is not None:
            follow_rng = np.random.default_rng([int(seed), 1])
            follow_chips, follow_polarity, follow_layout = frame_pulses(follow["frame"], follow_rng)
            follow_ppm = float(follow["frame"].get("ppm", 0.0))
            last_pulse = delay + SAMPLES_PER_CHIP * float(np.max(chips)) / (1.0 + ppm * 1e-6)
            follow_start = last_pulse + float(follow.get("after", 0.0))
            length = max(length, int(np.ceil(follow_start + SAMPLES_PER_CHIP * follow_layout["end_chip"] * 1.001))
                         + int(follow.get("tail", 3 * follow_layout["P"])))
        if "length" in seg:
            length = int(seg["length"])
        phase0 = 2 * np.pi * rng.random() if frame.get("random_phase", True) else 0.0
        residual = None
        if "residual_hz" in frame and "residual_sample" in frame:
            residual = (float(frame["residual_sample"]), float(frame["residual_hz"]))
        elif "residual_hz" in frame:
            step_symbol = float(frame.get("residual_symbol", 0))
            step_sample = delay + step_symbol * layout["P"] / (1.0 + ppm * 1e-6)
            residual = (step_sample, float(frame["residual_hz"]))
        clean = render(chips, polarity, delays, gains, delay, ppm, length, phase0, residual)

        # Early copy of the preamble, on one path ahead of the first path
        copy_spec = frame.get("early_copy")
        if copy_spec is not None:
            advance = float(copy_spec.get("distance_m", 3.0)) / SPEED_OF_LIGHT * SAMPLE_RATE
            copy_gain = abs(gains[0]) * 10 ** (float(copy_spec.get("gain_db", 0.0)) / 20)
            copy_gain *= np.exp(2j * np.pi * rng.random())
            count = layout["preamble_pulses"] if copy_spec.get("parts") == "preamble" else layout["shr_pulses"]
            clean += render(chips[:count], polarity[:count], np.array([0.0]), np.array([copy_gain]),
                            delay - advance, ppm, length, phase0)
            truth["early_copy"] = {"advance": advance, "gain_db": float(copy_spec.get("gain_db", 0.0)),
                                   "pulses": int(count)}

        # Response of the channel on the sample grid near the first path
        grid = np.arange(-8, 48)
        fraction = delay - np.floor(delay)
        response = np.zeros(len(grid), dtype=np.complex128)
        for path_delay, gain in zip(delays, gains):
            response += gain * raised_cosine(grid - fraction - path_delay)
        response_peak = float(np.max(np.abs(response)))

        # Signal level and noise from the case's target
        symbols = int(frame["preamble"])
        nonzero = layout["nonzero"]
        amplitude = float(seg.get("amplitude", 8.0))
        energy = abs(gains[strongest]) ** 2 * nonzero * pulse_energy((fraction + delays[strongest]) % 1.0)
        if "acc_snr_db" in seg:
            amplitude = noise_rms * np.sqrt(10 ** (seg["acc_snr_db"] / 10) / (symbols * energy))
        elif "symbol_snr_db" in seg:
            amplitude = noise_rms * np.sqrt(10 ** (seg["symbol_snr_db"] / 10) / energy)
        elif "pnr_db" in seg:
            pnr_symbols = int(seg.get("pnr_symbols", symbols))
            amplitude = noise_rms * np.sqrt(10 ** (seg["pnr_db"] / 10) / (pnr_symbols * nonzero)) / response_peak
        if not seg.get("signal", True):
            amplitude = 0.0
        samples = amplitude * clean

        # Render the next frame through a channel of its own
        if follow is not None:
            follow_delays, follow_gains = channel_paths(follow["frame"].get("channel"), follow_rng)
            follow_phase = 2 * np.pi * follow_rng.random()
            follow_amplitude = float(follow.get("amplitude", amplitude))
            samples = samples + follow_amplitude * render(follow_chips, follow_polarity, follow_delays, follow_gains,
                                                          follow_start, follow_ppm, length, follow_phase)
            truth["next"] = {
                "last_pulse": last_pulse,
                "after": float(follow.get("after", 0.0)),
                "L": follow_layout["L"],
                "S": follow_layout["S"],
                "P": follow_layout["P"],
                "code": follow_layout["code"],
                "sfd": follow_layout["sfd"],
                "preamble": int(follow["frame"]["preamble"]),
                "ppm": follow_ppm,
                "amplitude": follow_amplitude,
                "first_path": follow_start,
                "marker": follow_start + SAMPLES_PER_CHIP * follow_layout["marker_chip"] / (1.0 + follow_ppm * 1e-6),
                "end_sample": follow_start + SAMPLES_PER_CHIP * follow_layout["end_chip"] / (1.0 + follow_ppm * 1e-6),
            }
        if parts is not None:
            parts["signal"] = samples.copy()

        # Ratios per accumulated symbol, for the measurements
        if noise_rms > 0 and amplitude > 0:
            truth["symbol_pnr_db"] = float(10 * np.log10(amplitude ** 2 * nonzero * response_peak ** 2
                                                         / noise_rms ** 2))
            truth["symbol_snr_db"] = float(10 * np.log10(amplitude ** 2 * energy / noise_rms ** 2))

        marker = delay + SAMPLES_PER_CHIP * layout["marker_chip"] / (1.0 + ppm * 1e-6)
        truth.update({
            "frame": True,
            "L": layout["L"],
            "S": layout["S"],
            "P": layout["P"],
            "code": layout["code"],
            "sfd": layout["sfd"],
            "preamble": symbols,
            "ppm": ppm,
            "residual_hz": float(frame.get("residual_hz", 0.0)),
            "amplitude": amplitude,
            "paths": [[float(d), float(abs(g)), float(np.angle(g))] for d, g in zip(delays, gains)],
            "first_path": delay,
            "marker": marker,
            "marker_chip": layout["marker_chip"],
            "end_sample": delay + SAMPLES_PER_CHIP * layout["end_chip"] / (1.0 + ppm * 1e-6),
        })
        if layout["payload"] is not None:
            truth["payload"] = dict(layout["payload"])
            truth["payload"]["start_sample"] = delay + SAMPLES_PER_CHIP * layout["payload"]["start_chip"] / (
                1.0 + ppm * 1e-6)

        # A window with the frame's registers but noise alone counts as no frame
        if not seg.get("signal", True):
            truth["frame"] = False
            truth["noise_window"] = True

    # Noise and level steps
    if noise_rms > 0:
        noise = rng.normal(size=(2, length)) * (noise_rms / np.sqrt(2))
        samples = samples + noise[0] + 1j * noise[1]
    for position, step_db in seg.get("level_steps", []):
        samples[int(position):] *= 10 ** (float(step_db) / 20)

    length += (-length) % 3
    samples = np.concatenate([samples, np.zeros(length - len(samples))])
    truth["length"] = length
    truth["noise_rms"] = noise_rms
    return samples, truth


# Register image

def ternary_field(values, ten_positions=()):
    word = 0
    for i, value in enumerate(values):
        bits = 0b10 if i in ten_positions else TERN_BITS[int(value)]
        word |= bits << (2 * i)
    return word


def ten_chips(frame, code):
    """Zero chips of the code that the registers write as 10, which reads as 0 like 00."""
    chosen = frame.get("zero_chips_as_10", [])
    if chosen == "all":
        chosen = [j for j, value in enumerate(code) if value == 0]
    chosen = [int(j) for j in chosen]
    if any(j >= len(code) or code[j] != 0 for j in chosen):
        raise ValueError("zero_chips_as_10 names a chip that is not a zero chip of the code")
    return set(chosen)


def frame_registers(frame, truth):
    """Configuration registers that describe the frame."""
    regs = {}
    length = truth["L"]
    spread = truth["S"]
    sfd = truth["sfd"]
    blocks = int(frame.get("sts_blocks", 8))
    burst = int(frame.get("burst", 1))
    regs[0x014] = (length | ((spread == 16) << 8) | ((len(sfd) == 16) << 9) | ((blocks & 0x3F) << 16)
                   | (bool(frame.get("rx_payload", frame.get("payload") is not None)) << 24)
                   | ((burst.bit_length() - 1) << 25))
    regs[0x018] = ternary_field(sfd)
    code = truth["code"]
    ten_positions = ten_chips(frame, code)
    for register in range(8):
        first = 16 * register
        regs[0x020 + 4 * register] = ternary_field(code[first:first + 16], {j - first for j in ten_positions})
    regs[0x06C] = int(round(2 ** 24 / truth["P"]))
    if "key" in frame:
        key = frame.get("rx_key", frame["key"])
        for n in range(4):
            regs[0x090 + 4 * n] = int.from_bytes(bytes(key[4 * n:4 * n + 4]), "big")
            regs[0x0A0 + 4 * n] = int.from_bytes(bytes(frame["counter"][4 * n:4 * n + 4]), "big")
    return regs


def to_stim(samples):
    scaled = np.round(np.stack([samples.real, samples.imag], axis=1) * STIM_SCALE)
    if np.any(np.abs(scaled) > STIM_LIMIT):
        raise ValueError("analog samples exceed the stimulus full scale")
    return scaled.astype("<i2")


# Case expansion

FRAME_KEYS = ("ppm", "residual_hz", "payload", "burst", "length_octet", "crc_error", "code", "preamble",
              "sts_blocks", "channel", "early_copy", "level_symbol", "level_ratio")


def set_field(segment, key, value):
    """Put a random or swept value in the segment, or in its frame for a frame field.

    A key of the form "next.FIELD" goes to the next frame entry of the segment.
    """
    if key.startswith("next."):
        segment = segment["next"]
        key = key[len("next."):]
    target = segment["frame"] if key in FRAME_KEYS else segment
    target[key] = value


def wrong_key(key, rng):
    """A receiver key drawn at random that differs from the transmitter's key."""
    while True:
        other = [int(b) for b in rng.integers(0, 256, 16)]
        if other != list(key):
            return other


def expand_segments(case):
    """Unroll repeat, sweep and random fields of the segment list.

    An entry with "draws" keeps only the repeats of those numbers. Every
    repeat is still drawn, so a kept one equals the same repeat of a case
    without "draws".
    """
    rng = np.random.default_rng(int(case.get("seed", 1)) + 7)
    segments = []
    for entry in case["segments"]:
        repeat = int(entry.get("repeat", 1))
        sweep = entry.get("sweep", {})
        sweep_key = next(iter(sweep), None)
        kept = entry.get("draws")
        for number_in_group in range(repeat):
            base = copy.deepcopy({k: v for k, v in entry.items()
                                  if k not in ("repeat", "sweep", "random", "choose", "random_int", "draws")})
            for key, (low, high) in entry.get("random", {}).items():
                set_field(base, key, float(rng.uniform(low, high)))

            # Draw whole values from lists and integers from ranges, which only payload cases use
            for key, values in entry.get("choose", {}).items():
                set_field(base, key, copy.deepcopy(values[int(rng.integers(0, len(values)))]))
            for key, (low, high) in entry.get("random_int", {}).items():
                set_field(base, key, int(rng.integers(low, high + 1)))
            if "frame" in base and base["frame"] is not None:
                base["frame"].setdefault("key", [int(b) for b in rng.integers(0, 256, 16)])
                base["frame"].setdefault("counter", [int(b) for b in rng.integers(0, 256, 16)])
                if base["frame"].get("wrong_key") and "rx_key" not in base["frame"]:
                    base["frame"]["rx_key"] = wrong_key(base["frame"]["key"], rng)
            if "next" in base:
                base["next"]["frame"].setdefault("key", [int(b) for b in rng.integers(0, 256, 16)])
                base["next"]["frame"].setdefault("counter", [int(b) for b in rng.integers(0, 256, 16)])
            group_seed = int(rng.integers(1, 2 ** 31))
            if kept is not None and number_in_group not in kept:
                continue
            values = sweep[sweep_key] if sweep_key else [None]
            for value in values:
                segment = copy.deepcopy(base)
                segment["group_seed"] = group_seed
                segment["group"] = len(segments) if value is None else number_in_group
                if sweep_key == "variant":
                    segment.update(copy.deepcopy(value))
                elif sweep_key:
                    set_field(segment, sweep_key, value)
                segments.append(segment)
    return segments


def generate(case, outdir):
    """Write stim.bin and truth.json for every segment of a case."""
    os.makedirs(outdir, exist_ok=True)
    chunks = []
    truths = []
    offset = 0
    for number, segment in enumerate(expand_segments(case)):
        samples, truth = build_segment(segment, segment["group_seed"])
        truth["offset"] = offset
        truth["segment"] = number
        truth["group"] = segment.get("group")
        truth["expect"] = segment.get("expect")
        if segment.get("frame") is not None:
            truth["regs"] = {str(a): v for a, v in frame_registers(segment["frame"], truth).items()}
        if "next" in truth:
            truth["next"]["regs"] = {str(a): v for a, v in frame_registers(segment["next"]["frame"],
                                                                             truth["next"]).items()}
        chunks.append(to_stim(samples))
        truths.append(truth)
        offset += truth["length"]
        print("segment %d: %d samples, frame %s" % (number, truth["length"], truth["frame"]), flush=True)
    np.concatenate(chunks).tofile(os.path.join(outdir, "stim.bin"))
    with open(os.path.join(outdir, "truth.json"), "w") as handle:
        json.dump(truths, handle, indent=1)
    return truths


def main():
    parser = argparse.ArgumentParser(description="Generate the stimulus and truth of a test case")
    parser.add_argument("case")
    parser.add_argument("outdir")
    args = parser.parse_args()
    with open(args.case) as handle:
        case = json.load(handle)
    generate(case, args.outdir)


if __name__ == "__main__":
    sys.exit(main())

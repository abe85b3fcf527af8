#!/usr/bin/env python3
"""Payload CRC, code and burst layout check of the generator and the C model."""

import ctypes
import os
import sys

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(ROOT, "dv", "gen"))

import trn_gen  # noqa: E402

BUILD = os.environ.get("BUILD", os.path.join(ROOT, "build"))
SEED = 20261221
MESSAGES = 300

# CRC-16/IBM-3740 (the CCITT variant with initial value 0xFFFF) check value,
# from the Catalogue of parametrised CRC algorithms, entry CRC-16/IBM-3740
CRC_CHECK_MESSAGE = b"123456789"
CRC_CHECK_VALUE = 0x29B1
GENERATORS = (0o133, 0o171)

failures = 0


def report(ok, name, detail=""):
    global failures
    print("%s %s %s" % ("PASS" if ok else "FAIL", name, detail), flush=True)
    if not ok:
        failures += 1


def load_model():
    lib = ctypes.CDLL(os.path.join(BUILD, "model", "libtrn_model.so"))
    lib.trn_model_crc16.argtypes = [ctypes.POINTER(ctypes.c_uint8), ctypes.c_int]
    lib.trn_model_crc16.restype = ctypes.c_uint16
    return lib


# Independent CRC: remainder of polynomial division over GF(2)

def crc_by_division(octets):
    """CRC as the remainder of M(x) * x^16 + I(x) * x^n modulo G(x), for a
    message M of n bits and the initial value I(x) = 0xFFFF."""
    bits = len(octets) * 8
    message = int.from_bytes(bytes(octets), "big") if octets else 0
    dividend = (message << 16) ^ (0xFFFF << bits)
    generator = (1 << 16) | 0x1021
    for position in range(dividend.bit_length() - 1, 15, -1):
        if dividend >> position & 1:
            dividend ^= generator << (position - 16)
    return dividend


# Independent encoder: convolution with the generator taps modulo 2

def encode_by_convolution(bits):
    taps = [np.array([(g >> (6 - j)) & 1 for j in range(7)]) for g in GENERATORS]
    streams = [np.convolve(np.array(bits, dtype=np.int64), t)[:len(bits)] % 2 for t in taps]
    coded = np.empty(2 * len(bits), dtype=np.int64)
    coded[0::2] = streams[0]
    coded[1::2] = streams[1]
    return [int(b) for b in coded]


def octet_bits(octets):
    return [(octet >> (7 - b)) & 1 for octet in octets for b in range(8)]


def check_crc(lib, rng):
    """Known answer, then random messages through three implementations."""
    check = list(CRC_CHECK_MESSAGE)
    buffer = (ctypes.c_uint8 * len(check))(*check)
    values = (trn_gen.crc16_ccitt(check), crc_by_division(check), lib.trn_model_crc16(buffer, len(check)))
    report(all(v == CRC_CHECK_VALUE for v in values), "pld_crc_known_answer",
           "generator %04x division %04x model %04x, expected %04x" % (values + (CRC_CHECK_VALUE,)))

    mismatches = 0
    for number in range(MESSAGES):
        count = int(rng.integers(0, 131)) if number else 0
        octets = [int(v) for v in rng.integers(0, 256, count)]
        buffer = (ctypes.c_uint8 * max(count, 1))(*octets)
        values = {trn_gen.crc16_ccitt(octets), crc_by_division(octets), lib.trn_model_crc16(buffer, count)}
        if len(values) != 1:
            mismatches += 1
    report(mismatches == 0, "pld_crc_random", "%d messages of 0 to 130 octets, %d mismatches" % (MESSAGES, mismatches))


def check_encoder(rng):
    """Impulse response and random inputs against the convolution form."""
    impulse = trn_gen.convolve_bits([1] + [0] * 6)
    expected = []
    for j in range(7):
        expected += [(GENERATORS[0] >> (6 - j)) & 1, (GENERATORS[1] >> (6 - j)) & 1]
    report(impulse == expected, "pld_encoder_impulse", "".join(map(str, impulse)))

    mismatches = 0
    for _ in range(MESSAGES):
        bits = [int(b) for b in rng.integers(0, 2, int(rng.integers(1, 2100)))]
        if trn_gen.convolve_bits(bits) != encode_by_convolution(bits):
            mismatches += 1
    report(mismatches == 0, "pld_encoder_random", "%d inputs, %d mismatches" % (MESSAGES, mismatches))

    # Length and framing of a whole payload
    wrong = 0
    for length in (0, 1, 126, 127):
        data = [int(v) for v in rng.integers(0, 256, length)]
        octets = trn_gen.payload_octets(data)
        crc = crc_by_division([length] + data)
        bits = octet_bits([length] + data + [crc >> 8, crc & 0xFF]) + [0] * 6
        coded = trn_gen.payload_coded_bits(octets)
        if coded != encode_by_convolution(bits) or len(coded) != 2 * (8 * (length + 3) + 6):
            wrong += 1
    report(wrong == 0, "pld_payload_bits", "lengths 0, 1, 126 and 127, %d wrong" % wrong)


def check_layout(name, ppm, burst, length, seed):
    """Recover the coded bits of a noise-free frame at the pulse positions of
    the frame format, derotated by the known carrier, and compare them with an
    independent encoding of the octets in the truth."""
    segment = {"delay": 100.0, "amplitude": 8.0, "tail": 64,
               "frame": {"code": {"kind": "mseq", "length": 31}, "S": 4, "preamble": 4,
                         "sts_blocks": 8, "key": list(range(16)), "counter": [7] * 16, "ppm": ppm, "random_phase": False,
                         "payload": length, "burst": burst}}
    parts = {}
    _, truth = trn_gen.build_segment(segment, seed, parts)
    signal = parts["signal"]
    payload = truth["payload"]
    octets = [payload["length_octet"]] + payload["data"]
    crc = crc_by_division(octets)
    expected = encode_by_convolution(octet_bits(octets + [crc >> 8, crc & 0xFF]) + [0] * 6)

    drift = 1.0 + ppm * 1e-6
    rotation = 2 * np.pi * ppm * 1e-6 * trn_gen.CARRIER / trn_gen.SAMPLE_RATE
    pulses = len(expected) * burst
    centre = payload["start_sample"] + 2 * trn_gen.STS_SPACING * np.arange(pulses) / drift
    nearest = np.round(centre).astype(np.int64)
    values = np.real(signal[nearest] * np.exp(-1j * rotation * (nearest - segment["delay"])))
    signs = (values < 0).astype(np.int64).reshape(-1, burst)
    consistent = bool(np.all(signs == signs[:, :1]))
    recovered = [int(b) for b in signs[:, 0]]
    smallest = float(np.min(np.abs(values)))
    past_end = truth["end_sample"] <= len(signal)
    ok = consistent and recovered == expected and crc == payload["crc"] and past_end and smallest > 1.0
    report(ok, name, "%+d ppm, %d pulses per bit, %d octets, %d coded bits, smallest pulse %.2f"
           % (ppm, burst, length, len(expected), smallest))


def main():
    rng = np.random.default_rng(SEED)
    lib = load_model()
    print("pld_check: CRC-16-CCITT", flush=True)
    check_crc(lib, rng)
    print("pld_check: K = 7 code", flush=True)
    check_encoder(rng)
    print("pld_check: payload bursts in generated frames", flush=True)
    check_layout("pld_layout_burst1", 0.0, 1, 5, 11)
    check_layout("pld_layout_burst2", 0.0, 2, 1, 12)
    check_layout("pld_layout_burst4", 0.0, 4, 0, 13)
    check_layout("pld_layout_burst8", 0.0, 8, 9, 14)
    check_layout("pld_layout_burst16_plus40", 40.0, 16, 127, 15)
    check_layout("pld_layout_burst16_minus40", -40.0, 16, 127, 16)
    print("pld_check: %d failed" % failures, flush=True)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

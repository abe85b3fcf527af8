#!/usr/bin/env python3
"""STS polarity cross-check of the C model against the cryptography package."""

import ctypes
import os
import sys

import numpy as np
from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(ROOT, "dv", "gen"))

import trn_gen  # noqa: E402

BUILD = os.environ.get("BUILD", os.path.join(ROOT, "build"))
SEED = 20261220
KEYS = 200

failures = 0


def report(ok, name, detail=""):
    global failures
    print("%s %s %s" % ("PASS" if ok else "FAIL", name, detail), flush=True)
    if not ok:
        failures += 1


def load_model():
    lib = ctypes.CDLL(os.path.join(BUILD, "model", "libtrn_model.so"))
    block = ctypes.c_uint8 * 16
    lib.trn_model_aes128.argtypes = [block, block, block]
    lib.trn_model_aes128.restype = None
    lib.trn_model_sts_polarities.argtypes = [block, block, ctypes.c_int, ctypes.POINTER(ctypes.c_int8)]
    lib.trn_model_sts_polarities.restype = None
    return lib, block


def model_polarities(lib, block, key, counter, blocks):
    out = (ctypes.c_int8 * (128 * blocks))()
    lib.trn_model_sts_polarities(block(*key), block(*counter), blocks, out)
    return list(out)


def check_aes(lib, block, rng):
    """Encrypt random blocks under random keys with both implementations."""
    mismatches = 0
    for _ in range(KEYS):
        key = bytes(int(b) for b in rng.integers(0, 256, 16))
        plain = bytes(int(b) for b in rng.integers(0, 256, 16))
        expect = Cipher(algorithms.AES(key), modes.ECB()).encryptor().update(plain)
        out = block()
        lib.trn_model_aes128(block(*key), block(*plain), out)
        if bytes(out) != expect:
            mismatches += 1
    report(mismatches == 0, "sts_aes_random", "%d keys, %d mismatches" % (KEYS, mismatches))


def check_polarities(lib, block, rng):
    """Compare the pulse polarities for random and carry-heavy counters."""
    counters = [[0xFF] * 16, [0] * 8 + [0xFF] * 8, [0xFF] * 15 + [0xE0]]
    counters += [[int(b) for b in rng.integers(0, 256, 16)] for _ in range(20)]
    mismatches = 0
    for number, counter in enumerate(counters):
        key = [int(b) for b in rng.integers(0, 256, 16)]
        blocks = 8 + number % 25
        expect = trn_gen.sts_polarities(key, counter, blocks)
        if model_polarities(lib, block, key, counter, blocks) != expect:
            mismatches += 1
    report(mismatches == 0, "sts_polarity_crosscheck", "%d counters, %d mismatches" % (len(counters), mismatches))


def check_faults(lib, block, rng):
    """The generator's wrong key and counter offset change what the receiver expects."""
    case = {"seed": 5, "segments": [{"frame": {"preamble": 16, "code": {"length": 31}, "sts_blocks": 8,
                                               "wrong_key": True}}]}
    frame = trn_gen.expand_segments(case)[0]["frame"]
    truth = {"L": 31, "S": 4, "sfd": [0] * 8, "P": 248, "code": [1] * 31}
    regs = trn_gen.frame_registers(frame, truth)
    key_regs = b"".join(regs[0x090 + 4 * n].to_bytes(4, "big") for n in range(4))
    report(list(key_regs) == frame["rx_key"] and frame["rx_key"] != frame["key"], "sts_gen_wrong_key")

    key = [int(b) for b in rng.integers(0, 256, 16)]
    counter = [int(b) for b in rng.integers(0, 256, 16)]
    sent = trn_gen.sts_polarities(key, counter, 8, counter_offset=1)
    expected = model_polarities(lib, block, key, counter, 9)
    agree = sum(a == b for a, b in zip(sent, expected[:1024]))
    report(sent == expected[128:], "sts_gen_counter_offset", "%d of 1024 pulses agree with the receiver" % agree)


def check_early_copy():
    """The early copy leads the frame by 3 m and carries no STS."""
    frame = {"preamble": 16, "code": {"length": 31}, "sts_blocks": 8, "key": [1] * 16, "counter": [2] * 16,
             "random_phase": False}
    segment = {"frame": frame, "delay": 200.0, "noise_rms": 0.0}
    genuine, truth = trn_gen.build_segment(segment, 3)
    attacked, copy_truth = trn_gen.build_segment(dict(segment, frame=dict(frame, early_copy={})), 3)
    copy = attacked - genuine
    lags = np.arange(-32, 33)
    middle = slice(1000, 4000)
    scores = [abs(np.vdot(copy[middle], np.roll(genuine, -lag)[middle])) for lag in lags]
    lag = int(lags[int(np.argmax(scores))])
    advance = copy_truth["early_copy"]["advance"]
    start = int(2 * truth["marker_chip"] + 200 - 64)
    sts_energy = float(np.sum(np.abs(copy[start:]) ** 2))
    ok = lag == round(advance) and abs(advance - 9.991) < 0.001 and sts_energy < 1e-9
    report(ok, "sts_gen_early_copy", "lead %d samples (%.3f), copy energy in the STS %.1e" % (lag, advance, sts_energy))


def main():
    print("sts check: loading %s" % os.path.join(BUILD, "model", "libtrn_model.so"), flush=True)
    lib, block = load_model()
    rng = np.random.default_rng(SEED)
    print("sts check: AES-128 against the cryptography package", flush=True)
    check_aes(lib, block, rng)
    print("sts check: counter-mode polarities", flush=True)
    check_polarities(lib, block, rng)
    print("sts check: generator faults", flush=True)
    check_faults(lib, block, rng)
    check_early_copy()
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

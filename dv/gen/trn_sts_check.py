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
    context = ctypes.c_void_p
    lib.trn_model_aes128.argtypes = [block, block, block]
    lib.trn_model_aes128.restype = None
    lib.trn_model_sts_polarities.argtypes = [block, block, ctypes.c_int, ctypes.POINTER(ctypes.c_int8)]
    lib.trn_model_sts_polarities.restype = None
    lib.trn_new.restype = context
    lib.trn_free.argtypes = [context]
    lib.trn_set_reg.argtypes = [context, ctypes.c_uint32, ctypes.c_uint32]
    lib.trn_arm.argtypes = [context, ctypes.c_uint64]
    lib.trn_push.argtypes = [context] + [ctypes.c_int] * 7 + [ctypes.c_uint64]
    lib.trn_report_word.argtypes = [context, ctypes.c_int]
    lib.trn_report_word.restype = ctypes.c_uint32
    lib.trn_cir_i.argtypes = [context, ctypes.c_int]
    lib.trn_cir_q.argtypes = [context, ctypes.c_int]
    lib.trn_sts_cir_i.argtypes = [context, ctypes.c_int]
    lib.trn_sts_cir_q.argtypes = [context, ctypes.c_int]
    lib.trn_sts_query.argtypes = [context, ctypes.c_int]
    lib.trn_sts_query.restype = ctypes.c_int64
    lib.trn_unit_sts_arm.argtypes = [context]
    lib.trn_unit_sts_sample.argtypes = [context, ctypes.c_int64, ctypes.c_int, ctypes.c_int]
    lib.trn_unit_sts_slip.argtypes = [context, ctypes.c_int64, ctypes.c_int]
    lib.trn_unit_sts_sfd.argtypes = [context, ctypes.c_int64, ctypes.c_int, ctypes.c_int]
    lib.trn_sts_track_event.argtypes = [context, ctypes.c_int, ctypes.c_int]
    lib.trn_sts_track_event.restype = ctypes.c_int64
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


# Window rules written out a second time, sample by sample

SAT_LOW = -(1 << 19)
SAT_HIGH = (1 << 19) - 1


def reference_window(y, polarity, sfd, spread, slips, tracking):
    """Taps, saturation, end sample, tracking events and middle pulse of one window."""
    s, q, d = sfd
    count = len(polarity)
    reference = s + q + d + 2 * spread + 1024
    last = 16 * (count - 1) + 127
    late_step = np.zeros(len(y), dtype=np.int64)
    early_step = np.zeros(len(y), dtype=np.int64)
    for index, late in slips:
        if s <= index < len(y):
            (late_step if late else early_step)[index] += 1
    position = np.arange(len(y)) - reference - np.cumsum(late_step) + np.cumsum(early_step)
    dropped = late_step > 0

    padded = np.concatenate([np.zeros(16, dtype=np.int64), np.array(polarity, dtype=np.int64),
                             np.zeros(16, dtype=np.int64)])
    columns = np.arange(16)
    taps = np.zeros((256, 2), dtype=np.int64)
    saturated = False
    done = None
    mid = None
    centre = {}
    block_end = {}
    for n in range(len(y)):
        if dropped[n]:
            continue
        v = int(position[n])
        if -128 <= v <= last:
            row = v % 16
            signs = padded[(v + 128) // 16 - columns + 16]
            total = taps[16 * columns + row] + signs[:, None] * y[n][None, :]
            saturated |= bool(np.any((total < SAT_LOW) | (total > SAT_HIGH)))
            taps[16 * columns + row] = np.clip(total, SAT_LOW, SAT_HIGH)
            if v % 16 == 0 and 0 <= v // 16 < count:
                k = v // 16
                centre[k // 128] = centre.get(k // 128, 0) + polarity[k] * complex(int(y[n][0]), int(y[n][1]))
        for block in range(count // 128):
            if block not in block_end and v >= 16 * (128 * block + 127):
                block_end[block] = n
        if mid is None and v >= 8 * count - 2048:
            mid = n + 8 * count - v
        if v >= last:
            done = n
            break

    events = []
    running = 0
    for block in range(count // 128):
        partial = centre.get(block, 0)
        if block >= 1 and tracking and block in block_end:
            p_re, p_im, c_re, c_im = int(partial.real), int(partial.imag), int(running.real), int(running.imag)
            e_re = p_re * c_re + p_im * c_im
            e_im = p_im * c_re - p_re * c_im
            shift = max((abs(e_re) | abs(e_im)).bit_length() - 30, 0)
            events.append((block_end[block] + 384, e_re >> shift, e_im >> shift))
        running += partial
    return taps, saturated, done, events, mid


def unit_window(lib, regs, y, sfd, slips, sfd_after):
    """The same window through the model's sequence unit alone."""
    ctx = lib.trn_new()
    for addr, value in regs.items():
        lib.trn_set_reg(ctx, addr, value)
    lib.trn_unit_sts_arm(ctx)
    pending = sorted(slips)
    for n in range(len(y)):
        while pending and pending[0][0] == n:
            lib.trn_unit_sts_slip(ctx, n, pending.pop(0)[1])
        lib.trn_unit_sts_sample(ctx, n, int(y[n][0]), int(y[n][1]))
        if n == sfd_after:
            lib.trn_unit_sts_sfd(ctx, *sfd)
    taps = np.array([[lib.trn_sts_cir_i(ctx, t), lib.trn_sts_cir_q(ctx, t)] for t in range(256)])
    events = [tuple(lib.trn_sts_track_event(ctx, k, item) for item in range(3))
              for k in range(lib.trn_sts_query(ctx, 7))]
    done = lib.trn_sts_query(ctx, 3) if lib.trn_sts_query(ctx, 2) else None
    mid = lib.trn_sts_query(ctx, 6) if lib.trn_sts_query(ctx, 5) else None
    result = (taps, bool(lib.trn_sts_query(ctx, 4)), done, events, mid)
    lib.trn_free(ctx)
    return result


def check_window_rules(lib, rng):
    """Random windows with slips and saturation, model against the rules written out here."""
    for trial in range(6):
        blocks = [8, 9, 13, 32, 8, 10][trial]
        spread = 16 if trial % 2 else 4
        key = [int(b) for b in rng.integers(0, 256, 16)]
        counter = [int(b) for b in rng.integers(0, 256, 16)]
        polarity = trn_gen.sts_polarities(key, counter, blocks)
        period = int(rng.choice([248, 504, 1016, 1024]))
        s = int(rng.integers(1000, 3000))
        sfd = (s, int(rng.integers(2, period - 63)), int(rng.integers(-2, 2)))
        tracking = trial != 4
        length = s + 2 * spread + 1024 + sfd[1] + 16 * 128 * blocks + 400
        y = rng.integers(-128, 128, size=(length, 2))

        # Drive the centre column far past full scale to saturate it
        if trial == 3:
            pulse = np.clip((np.arange(length) - (s + sfd[1] + sfd[2] + 2 * spread + 1024) + 8) // 16, 0,
                            len(polarity) - 1)
            y = y + 200 * np.array(polarity)[pulse][:, None]

        # Slips on both sides of s, before the window and inside it
        slips = []
        index = s - int(rng.integers(50, 400))
        while index < length - 200:
            slips.append((index, int(rng.integers(0, 2))))
            index += int(rng.integers(5, 6000))

        # Make the last early slip skip the last window position
        if trial == 5:
            _, _, done, _, _ = reference_window(y, polarity, sfd, spread, slips, tracking)
            slips = [slip for slip in slips if slip[0] < done - 10] + [(done, 0)]

        regs = {0x014: 31 | (spread == 16) << 8 | blocks << 16, 0x0B4: int(tracking)}
        for n in range(4):
            regs[0x090 + 4 * n] = int.from_bytes(bytes(key[4 * n:4 * n + 4]), "big")
            regs[0x0A0 + 4 * n] = int.from_bytes(bytes(counter[4 * n:4 * n + 4]), "big")
        expect = reference_window(y, polarity, sfd, spread, slips, tracking)
        got = unit_window(lib, regs, y, sfd, slips, s + period - 1)
        same = [np.array_equal(expect[0], got[0]), expect[1] == got[1], expect[2] == got[2],
                expect[3] == got[3], expect[4] == got[4]]
        detail = "B %d, S %d, P %d, s q d %s, %d slips, saturated %s, end %s, %d tracking events, middle %s" % (
            blocks, spread, period, sfd, len(slips), got[1], got[2], len(got[3]), got[4])
        if not all(same):
            detail += ", differs in %s" % [name for name, ok in zip(("taps", "saturated", "end", "events", "middle"),
                                                                  same) if not ok]
        report(all(same) and expect[2] is not None, "sts_window_rules_%d" % trial, detail)


# STS window of generated frames

STS_DONE = 2
STS_REFERENCE = 1
STS_SATURATED = 4
STS_WINDOW = 11
STS_SLIPS_LATE = 12
STS_SLIPS_EARLY = 13
STS_PATH_DISTANCE = 15


def run_attempt(lib, frame, segment, seed, regs=None):
    """Run one generated frame through a model context until the outcome."""
    segment = dict(segment, frame=frame)
    samples, truth = trn_gen.build_segment(segment, seed)
    image = trn_gen.frame_registers(frame, truth)
    image[0x070] = 0x2000 | (int(frame["preamble"]) + len(truth["sfd"]) + 4)
    image.update(regs or {})
    ctx = lib.trn_new()
    for addr, value in image.items():
        lib.trn_set_reg(ctx, addr, value)
    lib.trn_set_reg(ctx, 0x0B0, 1)
    lib.trn_arm(ctx, 0)
    levels = np.clip(np.floor(np.stack([samples.real, samples.imag]) + 0.5), -32, 31).astype(int)
    done = 0
    for cycle in range(len(samples) // 3):
        i = levels[0, 3 * cycle:3 * cycle + 3]
        q = levels[1, 3 * cycle:3 * cycle + 3]
        done = lib.trn_push(ctx, int(i[0]), int(q[0]), int(i[1]), int(q[1]), int(i[2]), int(q[2]), 0,
                            192 * cycle)
        if done:
            break
    result = {
        "done": done,
        "code": lib.trn_report_word(ctx, 0) & 0xF,
        "window": lib.trn_sts_query(ctx, STS_WINDOW),
        "saturated": lib.trn_sts_query(ctx, STS_SATURATED),
        "slips": lib.trn_sts_query(ctx, STS_SLIPS_LATE) + lib.trn_sts_query(ctx, STS_SLIPS_EARLY),
        "sts": np.array([complex(lib.trn_sts_cir_i(ctx, t), lib.trn_sts_cir_q(ctx, t)) for t in range(256)]),
        "cir": np.array([complex(lib.trn_cir_i(ctx, t), lib.trn_cir_q(ctx, t)) for t in range(truth["P"])]),
        "peak_tap": (lib.trn_report_word(ctx, 5) >> 16) & 0x3FF,
        "path_distance": lib.trn_sts_query(ctx, STS_PATH_DISTANCE),
        "sts_pnr": lib.trn_report_word(ctx, 14) >> 16,
        "truth": truth,
    }
    lib.trn_free(ctx)
    return result


def window_figures(result):
    """Peak tap, its height, and the height over the rms of the other taps of its row."""
    magnitude = np.abs(result["sts"])
    peak = int(np.argmax(magnitude))
    row = magnitude[peak % 16::16]
    others = np.delete(row, peak // 16)
    floor = float(np.sqrt(np.mean(others ** 2))) or 1.0
    return peak, float(magnitude[peak]), float(magnitude[peak]) / floor


STS_FRAME = {"code": {"kind": "mseq", "length": 31}, "S": 4, "preamble": 24, "sts_blocks": 8,
             "key": list(range(16)), "counter": [0xA5] * 16, "random_phase": True}
STS_SEGMENT = {"amplitude": 10.0, "noise_rms": 0.5, "delay": 300.0}


def check_window(lib):
    """Window placement and contrast on clean, wrong-key, off-by-one and early-copy frames."""
    clean = run_attempt(lib, dict(STS_FRAME), STS_SEGMENT, 11)
    peak, height, contrast = window_figures(clean)
    ok = clean["code"] == 0 and clean["window"] == 2 and peak == 128 and contrast > 20 and not clean["saturated"]
    report(ok, "sts_window_clean", "code %d, window %d, peak tap %d, height %.0f, %.1f times the row rms"
           % (clean["code"], clean["window"], peak, height, contrast))
    distance = clean["path_distance"]
    report(clean["code"] == 0 and abs(distance) <= 64, "sts_cross_check_clean",
           "code %d, STS timestamp %+d units from the preamble timestamp" % (clean["code"], distance))

    for name, change in (("sts_window_wrong_key", {"wrong_key": True, "rx_key": [7] * 16}),
                         ("sts_window_counter_plus_one", {"counter_offset": 1}),
                         ("sts_window_counter_minus_one", {"counter_offset": -1})):
        result = run_attempt(lib, dict(STS_FRAME, **change), STS_SEGMENT, 11)
        wrong_peak, wrong_height, wrong_contrast = window_figures(result)
        ok = result["window"] == 2 and wrong_height < 0.2 * height and wrong_contrast < 5
        report(ok, name, "peak tap %d, height %.0f (clean %.0f), %.1f times the row rms"
               % (wrong_peak, wrong_height, height, wrong_contrast))
        report(result["code"] in (5, 6), name.replace("window", "cross_check"),
               "code %d, STS peak-to-noise %.2f" % (result["code"], result["sts_pnr"] / 256))

    copy = run_attempt(lib, dict(STS_FRAME, early_copy={"distance_m": 3.0, "gain_db": 0.0}), STS_SEGMENT, 11)
    peak, height, contrast = window_figures(copy)
    cir = np.abs(copy["cir"])
    genuine = copy["peak_tap"] + peak - 128
    ahead = float(np.max(np.abs(copy["sts"][peak - 11:peak - 8])))
    preamble_ahead = float(np.max(cir[genuine - 11:genuine - 8])) / float(cir[genuine])
    ok = copy["window"] == 2 and peak in (128, 138) and ahead < 0.1 * height and preamble_ahead > 0.5
    report(ok, "sts_window_early_copy", "STS peak tap %d, STS 10 taps ahead %.2f of the peak, preamble CIR %.2f"
           % (peak, ahead / height, preamble_ahead))
    distance = copy["path_distance"]
    report(copy["code"] in (5, 6) and 600 <= distance <= 680, "sts_cross_check_early_copy",
           "code %d, STS timestamp %+d units from the preamble timestamp" % (copy["code"], distance))


def check_drift(lib):
    """A 4,096-pulse STS at +-40 ppm stays on tap 128 with its coherent height."""
    frame = dict(STS_FRAME, sts_blocks=32)
    base = run_attempt(lib, frame, STS_SEGMENT, 12)
    _, base_height, _ = window_figures(base)
    for ppm in (40.0, -40.0):
        result = run_attempt(lib, dict(frame, ppm=ppm), STS_SEGMENT, 12)
        peak, height, contrast = window_figures(result)
        ok = result["code"] == 0 and result["window"] == 2 and abs(peak - 128) <= 1 and height > 0.8 * base_height
        report(ok, "sts_window_ppm_%s40" % ("plus" if ppm > 0 else "minus"),
               "peak tap %d, height %.2f of the 0 ppm frame, %d slips in the window"
               % (peak, height / base_height, result["slips"]))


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
    print("sts check: window rules on random samples and slips", flush=True)
    check_window_rules(lib, rng)
    print("sts check: STS window of generated frames", flush=True)
    check_window(lib)
    check_drift(lib)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

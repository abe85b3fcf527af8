#!/usr/bin/env python3
"""Payload CRC, code and burst layout check of the generator and the C model."""

import ctypes
import os
import sys

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(ROOT, "dv", "gen"))
sys.path.insert(0, os.path.join(ROOT, "dv", "tb"))

import run_case  # noqa: E402
import trn_gen  # noqa: E402

BUILD = os.environ.get("BUILD", os.path.join(ROOT, "build"))
SEED = 20261221
MESSAGES = 300

# CRC-16/IBM-3740 (the CCITT variant with initial value 0xFFFF) check value,
# from the Catalogue of parametrised CRC algorithms, entry CRC-16/IBM-3740
CRC_CHECK_MESSAGE = b"123456789"
CRC_CHECK_VALUE = 0x29B1
GENERATORS = (0o133, 0o171)
ZERO_CYCLES = 20000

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
    lib.trn_model_viterbi.argtypes = [ctypes.POINTER(ctypes.c_int), ctypes.POINTER(ctypes.c_int), ctypes.c_int,
                                      ctypes.c_int, ctypes.POINTER(ctypes.c_uint8)]
    lib.trn_model_viterbi.restype = ctypes.c_int
    context = ctypes.c_void_p
    lib.trn_new.restype = context
    lib.trn_free.argtypes = [context]
    lib.trn_set_reg.argtypes = [context, ctypes.c_uint32, ctypes.c_uint32]
    lib.trn_arm.argtypes = [context, ctypes.c_uint64]
    lib.trn_push.argtypes = [context] + [ctypes.c_int] * 7 + [ctypes.c_uint64]
    lib.trn_rf_gain.argtypes = [context]
    lib.trn_packet_words.argtypes = [context]
    lib.trn_packet_word.argtypes = [context, ctypes.c_int]
    lib.trn_packet_word.restype = ctypes.c_uint32
    lib.trn_pld_query.argtypes = [context, ctypes.c_int]
    lib.trn_pld_query.restype = ctypes.c_int64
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


# Independent decoder: the rules of the Viterbi decoder specification with
# unbounded metrics, vectorised over the states

STATES = np.arange(64)
BRANCH_WORDS = [2 * STATES + x for x in (0, 1)]
BRANCH_BITS = [(np.array([bin(w & GENERATORS[0]).count("1") & 1 for w in words]),
                np.array([bin(w & GENERATORS[1]).count("1") & 1 for w in words])) for words in BRANCH_WORDS]
PREDECESSORS = [2 * (STATES % 32) + x for x in (0, 1)]


def soft_cost(soft, bits):
    return np.where(bits == 1, soft + 8, 7 - soft)


def viterbi_reference(soft_a, soft_b, end_step):
    """Decoded bits u[0] .. u[E-6] from the soft pairs of steps 0 .. max(E, 63)."""
    metric = np.full(64, 256, dtype=np.int64)
    metric[0] = 0
    last = max(end_step, 63)
    decisions = []
    bits = {}

    def trace(start, state, first, final):
        for t in range(start, first - 1, -1):
            if t <= final:
                bits[t] = (state >> 5) & 1
            if t > first:
                state = 2 * (state % 32) + int(decisions[t][state])

    for t in range(last + 1):
        candidates = [metric[PREDECESSORS[x]] + soft_cost(soft_a[t], BRANCH_BITS[x][0])
                      + soft_cost(soft_b[t], BRANCH_BITS[x][1]) for x in (0, 1)]
        take_one = candidates[1] < candidates[0]
        decisions.append(take_one)
        metric = np.where(take_one, candidates[1], candidates[0])
        if t >= 63 and (t - 63) % 16 == 0 and (t == 63 or t <= end_step):
            block = (t - 63) // 16
            trace(t, int(np.argmin(metric)), 16 * block, 16 * block + 15)
    blocks = 1 if end_step < 79 else (end_step - 63) // 16 + 1
    trace(end_step, 0, 16 * blocks, end_step - 6)
    return [bits[t] for t in range(end_step - 5)]


def model_viterbi(lib, soft_a, soft_b, end_step):
    steps = len(soft_a)
    out = (ctypes.c_uint8 * steps)()
    count = lib.trn_model_viterbi((ctypes.c_int * steps)(*soft_a), (ctypes.c_int * steps)(*soft_b), steps,
                                  end_step, out)
    return list(out[:count]) if count >= 0 else None


def soft_pairs(coded, burst, pulse_snr_db, rng, extra):
    """Soft values of coded bits as the combiner gives them for a burst: the sum
    of burst pulses of unit amplitude in noise, scaled to about two steps of
    noise and quantised to -8 .. 7."""
    sigma = 10 ** (-pulse_snr_db / 20)
    sign = 1.0 - 2.0 * np.concatenate([np.array(coded, dtype=np.float64), rng.integers(0, 2, 2 * extra)])
    combined = burst * sign + rng.normal(size=len(sign)) * sigma * np.sqrt(burst)
    scale = 2.0 / (sigma * np.sqrt(burst))
    soft = np.clip(np.floor(combined * scale), -8, 7).astype(np.int64)
    return [int(v) for v in soft[0::2]], [int(v) for v in soft[1::2]]


def check_decoder(lib, rng):
    """The model's decoder against the independent one, and clean decoding."""
    mismatches = 0
    wrong_clean = 0
    cases = 0
    for length in list(range(0, 128)) + [int(v) for v in rng.integers(0, 128, 72)]:
        data = [int(v) for v in rng.integers(0, 256, length)]
        octets = trn_gen.payload_octets(data)
        coded = trn_gen.payload_coded_bits(octets)
        end_step = 8 * (length + 3) + 5
        sent = octet_bits(octets)
        extra = max(64 - (end_step + 1), 0) + int(rng.integers(0, 40))
        burst = int(rng.choice(trn_gen.PAYLOAD_BURSTS))
        snr = float(rng.uniform(-6.0, 6.0))
        soft_a, soft_b = soft_pairs(coded, burst, snr, rng, extra)
        got = model_viterbi(lib, soft_a, soft_b, end_step)
        if got != viterbi_reference(soft_a, soft_b, end_step):
            mismatches += 1
        clean_a, clean_b = soft_pairs(coded, 1, 60.0, rng, extra)
        if model_viterbi(lib, clean_a, clean_b, end_step) != sent:
            wrong_clean += 1
        cases += 1
    report(mismatches == 0, "pld_decoder_reference", "%d payloads of 0 to 127 octets in noise, %d mismatches"
           % (cases, mismatches))
    report(wrong_clean == 0, "pld_decoder_clean", "%d clean payloads, %d decoded wrong" % (cases, wrong_clean))


def model_frame(lib, segment, seed, regs):
    """Run one generated frame through the model with the testbench's RF stage
    and ADC, and return the truth and the packet words."""
    samples, truth = trn_gen.build_segment(segment, seed)
    context = lib.trn_new()
    image = dict(run_case.RESET_VALUES)
    image.update({run_case.REGS[name]: value for name, value in regs.items()})
    image.update(trn_gen.frame_registers(segment["frame"], truth))
    for addr, value in sorted(image.items()):
        lib.trn_set_reg(context, addr, value & 0xFFFFFFFF)
    lib.trn_set_reg(context, run_case.REGS["STS_COMMIT"], 1)
    settle = (image[run_case.REGS["AGC_TIMING"]] >> 16) & 0xFF
    lib.trn_arm(context, 0)
    stim = trn_gen.to_stim(samples).astype(np.float64) / trn_gen.STIM_SCALE
    gains = []
    done = 0

    # Zero pins follow the segment, because a short payload is decoded on later steps
    for cycle in range(len(stim) // 3 + ZERO_CYCLES):
        gain = gains[cycle - settle] if cycle >= settle else lib.trn_rf_gain(context)
        pins = [0] * 6
        if cycle < len(stim) // 3:
            level = np.floor(stim[3 * cycle:3 * cycle + 3] * 10 ** ((gain - 16) / 10.0) + 0.5)
            pins = [int(v) for v in np.clip(level, -32, 31).reshape(-1)]
        done = lib.trn_push(context, *pins, 0, 192 * cycle)
        gains.append(lib.trn_rf_gain(context))
        if done:
            break
    if not done:
        words = []
    else:
        words = [lib.trn_packet_word(context, k) for k in range(lib.trn_packet_words(context))]
    tracks = lib.trn_pld_query(context, 13)
    lib.trn_free(context)
    return truth, words, tracks


def check_model_frame(lib, name, frame, seed, code=0, regs=None):
    """The model receives a generated payload frame: outcome, length octet and data."""
    base = {"code": {"kind": "mseq", "length": 31}, "S": 4, "preamble": 24, "sts_blocks": 8,
            "key": list(range(16)), "counter": [0x5A] * 16}
    base.update(frame)
    segment = {"amplitude": 10.0, "noise_rms": 0.5, "delay": 300.25, "frame": base}
    truth, words, tracks = model_frame(lib, segment, seed, regs or {})
    if not words:
        report(False, name, "the model did not decide within %d cycles after the segment" % ZERO_CYCLES)
        return
    payload = truth["payload"]
    count = (words[0] >> 16) & 0xFF
    octets = [(words[16 + k // 4] >> (8 * (k % 4))) & 0xFF for k in range(count)]
    expected = payload["data"] if code == 0 else []
    ok = ((words[0] & 0xF) == code and octets == expected and len(words) == 16 + (count + 3) // 4
          and (words[15] >> 16) & 0xFF == payload["length_octet"])
    report(ok, name, "code %d (expected %d), length octet %d, %d octets, %d tracking events"
           % (words[0] & 0xF, code, (words[15] >> 16) & 0xFF, count, tracks))


def main():
    rng = np.random.default_rng(SEED)
    lib = load_model()
    print("pld_check: CRC-16-CCITT", flush=True)
    check_crc(lib, rng)
    print("pld_check: K = 7 code", flush=True)
    check_encoder(rng)
    print("pld_check: reference decoder", flush=True)
    check_decoder(lib, rng)
    print("pld_check: payload bursts in generated frames", flush=True)
    check_layout("pld_layout_burst1", 0.0, 1, 5, 11)
    check_layout("pld_layout_burst2", 0.0, 2, 1, 12)
    check_layout("pld_layout_burst4", 0.0, 4, 0, 13)
    check_layout("pld_layout_burst8", 0.0, 8, 9, 14)
    check_layout("pld_layout_burst16_plus40", 40.0, 16, 127, 15)
    check_layout("pld_layout_burst16_minus40", -40.0, 16, 127, 16)
    print("pld_check: generated frames through the model", flush=True)
    check_model_frame(lib, "pld_model_length_0", {"payload": 0, "burst": 1}, 21)
    check_model_frame(lib, "pld_model_burst2", {"payload": 10, "burst": 2}, 22)
    check_model_frame(lib, "pld_model_burst4", {"payload": 1, "burst": 4}, 23)
    check_model_frame(lib, "pld_model_burst8", {"payload": 33, "burst": 8}, 24)
    check_model_frame(lib, "pld_model_length_error", {"payload": 3, "burst": 2, "length_octet": 200}, 25,
                      code=7)
    check_model_frame(lib, "pld_model_crc_error", {"payload": 20, "burst": 1, "crc_error": 0x0400}, 26, code=8)
    check_model_frame(lib, "pld_model_plus40_burst16", {"payload": 127, "burst": 16, "sts_blocks": 32,
                                                        "ppm": 40.0}, 27, regs={"STS_CFG": 1})
    check_model_frame(lib, "pld_model_minus40_burst16", {"payload": 127, "burst": 16, "sts_blocks": 32,
                                                         "ppm": -40.0}, 28, regs={"STS_CFG": 1})
    print("pld_check: %d failed" % failures, flush=True)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

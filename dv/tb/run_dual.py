#!/usr/bin/env python3
"""Two-chain test runner."""

import argparse
import ctypes
import glob
import json
import math
import os
import re
import subprocess
import sys
import time

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(ROOT, "dv", "gen"))
sys.path.insert(0, os.path.join(ROOT, "dv", "tb"))

import trn_gen  # noqa: E402
import run_case  # noqa: E402

BUILD = run_case.BUILD
SIM = os.environ.get("TRN_TB_DUAL_SIM", os.path.join(BUILD, "tbdual", "obj", "Vtrn_tb_dual"))
ARM_LAT = 8
TIME_STEP = 192
TRACE_DETECT_INDEX = 2
TRACE_NCO_INDEX = 5


def model_library():
    lib = run_case.model_library()
    lib.trn_report_word.argtypes = [ctypes.c_void_p, ctypes.c_int]
    lib.trn_report_word.restype = ctypes.c_uint32
    return lib


def chain_samples(segment, seed):
    """Samples of chain 0 and chain 1: one signal, chain 1 turned by the channel phase, independent noise."""
    parts = {}
    samples, truth = trn_gen.build_segment(segment, seed, parts)
    phase = math.radians(float(segment.get("phase_deg", 0.0)))
    rng = np.random.default_rng(seed + 1)
    noise = rng.normal(size=(2, len(samples))) * (truth["noise_rms"] / np.sqrt(2))
    signal = np.concatenate([parts["signal"], np.zeros(len(samples) - len(parts["signal"]))])
    second = signal * np.exp(1j * phase) + noise[0] + 1j * noise[1]
    return samples, second, truth


class GainLog:
    """The gain codes of one chain by cycle, from the GAIN lines of the bench."""

    def __init__(self, entries):
        self.cycles = np.array([c for c, _ in entries], dtype=np.int64)
        self.codes = np.array([g for _, g in entries], dtype=np.int64)

    def at(self, cycles):
        """The code on rf_gain in each of the given cycles."""
        position = np.searchsorted(self.cycles, np.asarray(cycles, dtype=np.int64), side="right") - 1
        return self.codes[np.maximum(position, 0)]


def pins_of(stim, gains):
    """ADC codes of a stimulus array as the bench quantizes them, with the gain of each sample."""
    scaled = stim.astype(np.float64) / trn_gen.STIM_SCALE * 10 ** ((gains.astype(np.float64) - 16) / 10.0)
    return np.clip(np.floor(scaled + 0.5), -32, 31).astype(np.int64)


def score(lib, image, pins, first, time0, words, gain_at):
    """Run the model on one chain's pins from sample first on and compare the report."""
    context = lib.trn_new()
    for addr, value in sorted(image.items()):
        lib.trn_set_reg(context, addr, value & 0xFFFFFFFF)
    lib.trn_set_reg(context, run_case.REGS["STS_COMMIT"], 1)
    lib.trn_arm(context, time0)
    total = len(pins) // 3
    done = 0
    cycle = 0
    gain_bad = 0
    while not done and cycle < total + 400000:
        index = first + 3 * cycle
        lanes = []
        for lane in range(3):
            n = index + lane
            lanes.append(pins[n] if 0 <= n < len(pins) else (0, 0))
        done = lib.trn_push(context, int(lanes[0][0]), int(lanes[0][1]), int(lanes[1][0]), int(lanes[1][1]),
                            int(lanes[2][0]), int(lanes[2][1]), 0, (time0 + TIME_STEP * cycle) % (1 << 40))
        if lib.trn_rf_gain(context) != gain_at(cycle):
            gain_bad += 1
        cycle += 1
    model = [lib.trn_report_word(context, k) for k in range(16)]
    trace = {"detect": lib.trn_trace(context, TRACE_DETECT_INDEX), "nco": lib.trn_trace(context, TRACE_NCO_INDEX)}
    lib.trn_free(context)
    failures = []
    if not done:
        failures.append("model did not decide")
    if gain_bad:
        failures.append("rf_gain differs from the model in %d cycles" % gain_bad)
    for k in range(16):
        mask = 0xFFFF00FF if k == 0 else 0xFFFFFFFF
        if (words[k] ^ model[k]) & mask:
            failures.append("word %d: RTL %08x, model %08x" % (k, words[k], model[k]))
    return failures, trace


def wrap_angle(value):
    return (value + math.pi) % (2 * math.pi) - math.pi


def sts_phase(words):
    """Phase of the STS first-path tap, and the same corrected by the NCO phase at the middle STS pulse."""
    tap = complex(run_case.signed(words[12], 32), run_case.signed(words[13], 32))
    nco = 2 * math.pi * (words[14] & 0xFFFF) / 65536.0
    return math.atan2(tap.imag, tap.real), wrap_angle(math.atan2(tap.imag, tap.real) + nco)


def run_case_file(path, lib):
    with open(path) as handle:
        case = json.load(handle)
    name = case.get("name", os.path.splitext(os.path.basename(path))[0])
    workdir = os.path.join(BUILD, "tbdual", "cases", name)
    os.makedirs(workdir, exist_ok=True)
    print("tb: %s: generating" % name, flush=True)
    segments = trn_gen.expand_segments(case)
    streams = ([], [])
    truths = []
    for index, segment in enumerate(segments):
        first, second, truth = chain_samples(segment, segment["group_seed"])
        truth["regs"] = {str(k): v for k, v in trn_gen.frame_registers(segment["frame"], truth).items()}
        truth["phase_deg"] = float(segment.get("phase_deg", 0.0))
        truth["arm_gap"] = int(segment.get("arm_gap_cycles", 0))
        streams[0].append(trn_gen.to_stim(first))
        streams[1].append(trn_gen.to_stim(second))
        truths.append(truth)
    stims = [np.concatenate(s) for s in streams]
    for chain in range(2):
        stims[chain].tofile(os.path.join(workdir, "stim%d.bin" % chain))

    # Script: program both chains, start the signal, arm chain 1 later
    images = []
    lines = []
    for truth in truths:
        image = dict(run_case.RESET_VALUES)
        for reg, value in case.get("regs", {}).items():
            image[run_case.REGS[reg]] = run_case.number(value)
        for addr, value in truth["regs"].items():
            image[int(addr)] = value
        images.append(image)
        for chain in range(2):
            for addr, value in sorted(image.items()):
                if 0x014 <= addr <= 0x0AC or addr == run_case.REGS["STS_CFG"]:
                    lines.append("write %d %d %d" % (chain, addr, value))
            lines.append("write %d %d 1" % (chain, run_case.REGS["STS_COMMIT"]))
        lines.append("settle %d" % ((image[run_case.REGS["AGC_TIMING"]] >> 16) & 0xFF))
        lines.append("arm 0")
        lines.append("play %d" % truth["length"])
        lines.append("wait_cycles %d" % truth["arm_gap"])
        lines.append("arm 1")
        lines.append("wait_reports %d %d" % (2 * len(images), truth["length"] // 3 + 200000))
        lines.append("wait_cycles %d" % max(0, truth["length"] // 3 - truth["arm_gap"]))
    lines.append("end")
    script = os.path.join(workdir, "tb_script.txt")
    with open(script, "w") as handle:
        handle.write("\n".join(lines) + "\n")

    print("tb: %s: simulating %d frames on two chains" % (name, len(truths)), flush=True)
    if not os.path.exists(SIM):
        print("FAIL %s two-chain testbench not built" % name)
        return False
    start = time.time()
    log_path = os.path.join(workdir, "sim.log")
    with open(log_path, "w") as log:
        result = subprocess.run([SIM, "+script=" + script, "+stim0=" + os.path.join(workdir, "stim0.bin"),
                                 "+stim1=" + os.path.join(workdir, "stim1.bin"), "+verilator+rand+reset+2",
                                 "+verilator+seed+%d" % int(case.get("seed", 1)), "+watchdog=20000000"],
                                stdout=log, stderr=subprocess.STDOUT, cwd=workdir)
    with open(log_path) as handle:
        text = handle.read()
    _, errors, done = run_case.parse_log(text)
    failures = []
    if result.returncode != 0:
        failures.append("simulator exit status %d" % result.returncode)
    if not done:
        failures.append("simulation did not finish")
    failures += errors[:10]
    plays = [(int(c), int(t)) for c, t in re.findall(r"^PLAY cycle (\d+) time (\d+)", text, re.M)]
    arms = {0: [], 1: []}
    for chain, cycle in re.findall(r"^ARM chain (\d) cycle (\d+)", text, re.M):
        arms[int(chain)].append(int(cycle))
    gain_entries = {0: [], 1: []}
    for chain, cycle, code in re.findall(r"^GAIN chain (\d) cycle (\d+) code (\d+)", text, re.M):
        gain_entries[int(chain)].append((int(cycle), int(code)))
    gain_logs = [GainLog(gain_entries[chain]) for chain in range(2)]
    if not gain_entries[0] or not gain_entries[1]:
        failures.append("no gain code logged")
        truths = []
    reports = {0: [], 1: []}
    for chain, words in re.findall(r"^REPORT chain (\d) cycle \d+ words((?: [0-9a-f]{8})+)", text, re.M):
        reports[int(chain)].append([int(w, 16) for w in words.split()])
    if len(plays) != len(truths) or any(len(arms[c]) != len(truths) or len(reports[c]) != len(truths)
                                        for c in range(2)):
        failures.append("%d plays, arms %s, reports %s for %d frames"
                        % (len(plays), [len(arms[c]) for c in range(2)], [len(reports[c]) for c in range(2)],
                           len(truths)))
        truths = []

    # Score every report against the model and compare the phases
    tolerance = float(case.get("checks", {}).get("phase_tolerance_deg", 2.0))
    stream_base = 0
    figures = []
    for index, truth in enumerate(truths):
        play_cycle, play_time = plays[index]
        phases = []
        nco_stream = []
        for chain in range(2):
            words = reports[chain][index]
            settle = (images[index][run_case.REGS["AGC_TIMING"]] >> 16) & 0xFF
            stim = stims[chain][stream_base:stream_base + truth["length"]]
            sample_cycles = play_cycle + np.arange(len(stim)) // 3
            pins = pins_of(stim, gain_logs[chain].at(sample_cycles - settle).reshape(-1, 1))
            first_cycle = arms[chain][index] + ARM_LAT
            first = 3 * (first_cycle - play_cycle)
            time0 = (play_time + TIME_STEP * (first_cycle - play_cycle)) % (1 << 40)
            problems, trace = score(lib, images[index], pins, first, time0, words,
                                    lambda cycle, log=gain_logs[chain], base=first_cycle: int(log.at([base + cycle])[0]))
            failures += ["frame %d chain %d: %s" % (index, chain, p) for p in problems]
            if words[0] & 0xF != 0:
                failures.append("frame %d chain %d: code %d, expected OK" % (index, chain, words[0] & 0xF))
            phases.append(sts_phase(words))
            nco_stream.append(trace["nco"] + first)
        passes = (nco_stream[1] - nco_stream[0]) / float(truth["P"])
        raw = math.degrees(wrap_angle(phases[1][0] - phases[0][0] - math.radians(truth["phase_deg"])))
        corrected = math.degrees(wrap_angle(phases[1][1] - phases[0][1] - math.radians(truth["phase_deg"])))
        figures.append("frame %d: channel phase %+.1f deg, NCO loads %.2f symbols apart, STS tap phase difference "
                       "less the channel %+.2f deg raw, %+.3f deg corrected"
                       % (index, truth["phase_deg"], passes, raw, corrected))
        if abs(passes) < 1.0:
            failures.append("frame %d: the chains loaded their NCO %.2f symbols apart, not on different passes"
                            % (index, passes))
        if abs(corrected) > tolerance:
            failures.append("frame %d: corrected phase difference off the channel by %+.3f deg, tolerance %.1f deg"
                            % (index, corrected, tolerance))
        stream_base += truth["length"]

    for figure in figures:
        print("tb: %s: %s" % (name, figure))
    verdict = "PASS" if not failures else "FAIL"
    print("%s %s (%d frames, %.0f s)" % (verdict, name, len(truths), time.time() - start))
    for failure in failures[:12]:
        print("    " + failure)
    print("    log: %s" % log_path, flush=True)
    return not failures


def main():
    parser = argparse.ArgumentParser(description="Run the two-chain cases")
    parser.add_argument("cases", nargs="*")
    args = parser.parse_args()
    paths = list(args.cases)
    if not paths:
        for path in sorted(glob.glob(os.path.join(run_case.CASES, "*.json"))):
            with open(path) as handle:
                if json.load(handle).get("set") == "dual":
                    paths.append(path)
    if not paths:
        print("FAIL tb_dual no case found")
        return 1
    lib = model_library()
    for path in paths:
        run_case_file(path, lib)
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Run top-level test cases: generate, simulate, judge."""

import argparse
import concurrent.futures
import glob
import json
import math
import os
import re
import subprocess
import sys
import threading
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(ROOT, "dv", "gen"))

import trn_gen  # noqa: E402

sys.path.insert(0, os.path.join(ROOT, "dv", "tb"))
import trn_reg_table  # noqa: E402

BUILD = os.environ.get("BUILD", os.path.join(ROOT, "build"))
SIM = os.environ.get("TRN_TB_SIM", os.path.join(BUILD, "tb", "obj", "Vtrn_tb"))
CASES = os.path.join(ROOT, "dv", "tests", "cases")
TIME_UNIT_CM = 100 * 299792458.0 / (64 * trn_gen.SAMPLE_RATE)
CODE_NAMES = {"OK": 0, "ACQ_TIMEOUT": 1, "SFD_TIMEOUT": 2, "FALSE_SFD": 3, "RAM": 4, "STS_QUALITY": 5,
              "PATH_MISMATCH": 6, "LENGTH": 7, "CRC": 8, "CIR_HELD": 9, "ABORTED": 10,
              "PRE_QUALITY": 11}


def register_map():
    """Register addresses by name from the shared include file."""
    regs = {}
    with open(os.path.join(ROOT, "rtl", "include", "trn_regs.vh")) as handle:
        for match in re.finditer(r"TRN_REG_(\w+)\s*=\s*14'h([0-9A-Fa-f]+)", handle.read()):
            regs[match.group(1)] = int(match.group(2), 16)
    for n in range(1, 8):
        regs["CODE%d" % n] = regs["CODE0"] + 4 * n
    for n in range(1, 4):
        regs["STS_KEY%d" % n] = regs["STS_KEY0"] + 4 * n
        regs["STS_COUNTER%d" % n] = regs["STS_COUNTER0"] + 4 * n
    return regs


def reset_values():
    """Register reset values from the register table of the interface specification."""
    with open(os.path.join(ROOT, "doc", "interface.rst")) as handle:
        text = handle.read()
    values = {}
    pattern = r"\* - (0x[0-9A-Fa-f]{3})\n\s+- ``(\w+)``\n\s+- [^\n]+\n\s+- (0x[0-9A-Fa-f]{8})"
    for match in re.finditer(pattern, text):
        values[int(match.group(1), 16)] = int(match.group(3), 16)
    return values


REGS = register_map()
RESET_VALUES = reset_values()
PRINT_LOCK = threading.Lock()
MODEL_ONLY = False
JOBS = 4
FPT_ITEMS = ("sfd_time", "slip_pending", "symbols", "peak", "nsum", "edge", "first", "frac", "drift")
TRACE_PASSES = 9
CHECK_PASSES = 6


def number(value):
    return int(value, 0) if isinstance(value, str) else int(value)


def code_number(value):
    return CODE_NAMES[value] if isinstance(value, str) else int(value)


def model_library():
    """The reference model as a shared library, for the few cases that place stimulus by a model event."""
    import ctypes
    lib = ctypes.CDLL(os.path.join(BUILD, "model", "libtrn_model.so"))
    lib.trn_new.restype = ctypes.c_void_p
    lib.trn_free.argtypes = [ctypes.c_void_p]
    lib.trn_set_reg.argtypes = [ctypes.c_void_p, ctypes.c_uint32, ctypes.c_uint32]
    lib.trn_arm.argtypes = [ctypes.c_void_p, ctypes.c_uint64]
    lib.trn_push.argtypes = [ctypes.c_void_p] + [ctypes.c_int] * 7 + [ctypes.c_uint64]
    lib.trn_rf_gain.argtypes = [ctypes.c_void_p]
    lib.trn_trace.argtypes = [ctypes.c_void_p, ctypes.c_int]
    lib.trn_trace.restype = ctypes.c_int64
    return lib


def model_nco_load_index(case, samples, truth):
    """Sample of the NCO load for a segment, from the reference model with the testbench's RF stage and ADC.

    The samples before that sample are the same with or without a residual
    stepped in there, so the block loads its NCO at the same sample.
    """
    import numpy as np
    lib = model_library()
    context = lib.trn_new()
    image = dict(RESET_VALUES)
    for name, value in case.get("regs", {}).items():
        image[REGS[name]] = number(value)
    for addr, value in truth.get("regs", {}).items():
        image[int(addr)] = value
    for addr, value in sorted(image.items()):
        lib.trn_set_reg(context, addr, value & 0xFFFFFFFF)
    settle = (image[REGS["AGC_TIMING"]] >> 16) & 0xFF
    lib.trn_arm(context, 0)
    stim = trn_gen.to_stim(samples).astype(np.float64) / trn_gen.STIM_SCALE
    gains = []
    index = -1
    for cycle in range(len(stim) // 3):
        gain = gains[cycle - settle] if cycle >= settle else lib.trn_rf_gain(context)
        level = np.floor(stim[3 * cycle:3 * cycle + 3] * 10 ** ((gain - 16) / 10.0) + 0.5)
        pins = [int(v) for v in np.clip(level, -32, 31).reshape(-1)]
        lib.trn_push(context, *pins, 0, 192 * cycle)
        gains.append(lib.trn_rf_gain(context))
        index = lib.trn_trace(context, 5)
        if index > 0:
            break
    lib.trn_free(context)
    return index


def model_probe(case, samples, truth):
    """Coherent origin and SFD index of a segment from the reference model.

    The model runs with the testbench's RF stage and ADC and an SFD timeout of
    4,095 symbols, so the pass number does not depend on the timeout set later.
    """
    import numpy as np
    lib = model_library()
    context = lib.trn_new()
    image = dict(RESET_VALUES)
    for name, value in case.get("regs", {}).items():
        image[REGS[name]] = number(value)
    for addr, value in truth.get("regs", {}).items():
        image[int(addr)] = value
    image[REGS["SFD_CFG"]] |= 0xFFF
    for addr, value in sorted(image.items()):
        lib.trn_set_reg(context, addr, value & 0xFFFFFFFF)
    lib.trn_set_reg(context, REGS["STS_COMMIT"], 1)
    settle = (image[REGS["AGC_TIMING"]] >> 16) & 0xFF
    lib.trn_arm(context, 0)
    stim = trn_gen.to_stim(samples).astype(np.float64) / trn_gen.STIM_SCALE
    gains = []
    for cycle in range(len(stim) // 3):
        gain = gains[cycle - settle] if cycle >= settle else lib.trn_rf_gain(context)
        level = np.floor(stim[3 * cycle:3 * cycle + 3] * 10 ** ((gain - 16) / 10.0) + 0.5)
        pins = [int(v) for v in np.clip(level, -32, 31).reshape(-1)]
        done = lib.trn_push(context, *pins, 0, 192 * cycle)
        gains.append(lib.trn_rf_gain(context))
        if done:
            break
    sfd_index = lib.trn_trace(context, 7)
    origin = lib.trn_trace(context, 6)
    lib.trn_free(context)
    return origin, sfd_index


def model_sfd_pass(case, samples, truth):
    """Coherent pass in which the reference model declares the SFD of a segment, or None."""
    origin, sfd_index = model_probe(case, samples, truth)
    if sfd_index <= 0:
        return None
    return int(round((sfd_index - origin) / float(truth["P"])))


def segment_image(case, truth):
    image = dict(RESET_VALUES)
    for name, value in case.get("regs", {}).items():
        image[REGS[name]] = number(value)
    for addr, value in truth.get("regs", {}).items():
        image[int(addr)] = value
    return image


def model_attempt(job):
    """Report words, first-path values and preamble CIR of one segment from the reference model alone.

    The model runs with the testbench's RF stage and ADC from arm time 0 at
    the first sample, and gets idle zeros after the segment until it decides.
    """
    import ctypes
    import numpy as np
    image, stim, commit = job
    lib = model_library()
    lib.trn_report_word.argtypes = [ctypes.c_void_p, ctypes.c_int]
    lib.trn_report_word.restype = ctypes.c_uint32
    lib.trn_fpt_query.argtypes = [ctypes.c_void_p, ctypes.c_int]
    lib.trn_fpt_query.restype = ctypes.c_int64
    lib.trn_cir_i.argtypes = lib.trn_cir_q.argtypes = [ctypes.c_void_p, ctypes.c_int]
    context = lib.trn_new()
    for addr, value in sorted(image.items()):
        lib.trn_set_reg(context, addr, value & 0xFFFFFFFF)
    if commit:
        lib.trn_set_reg(context, REGS["STS_COMMIT"], 1)
    settle = (image[REGS["AGC_TIMING"]] >> 16) & 0xFF
    lib.trn_arm(context, 0)

    # Feed the pins through the RF gain, one level table per gain code
    scaled = stim.astype(np.float64) / trn_gen.STIM_SCALE
    cycles = len(scaled) // 3
    levels = {}
    gains = []
    done = 0
    for cycle in range(cycles + 300000):
        gain = gains[cycle - settle] if cycle >= settle else lib.trn_rf_gain(context)
        if cycle < cycles:
            if gain not in levels:
                levels[gain] = np.clip(np.floor(scaled * 10 ** ((gain - 16) / 10.0) + 0.5), -32, 31).astype(int)
                levels[gain] = levels[gain].reshape(-1).tolist()
            pins = levels[gain][6 * cycle:6 * cycle + 6]
        else:
            pins = [0] * 6
        done = lib.trn_push(context, *pins, 0, 192 * cycle)
        gains.append(lib.trn_rf_gain(context))
        if done:
            break
    words = [lib.trn_report_word(context, k) for k in range(16)]
    values = {name: lib.trn_fpt_query(context, k) for k, name in enumerate(FPT_ITEMS)}
    values["arm_time"] = arm_time(words)
    period = 2 * (image[REGS["FRAME"]] & 0x7F) * (16 if image[REGS["FRAME"]] >> 8 & 1 else 4)
    values["cir"] = [complex(lib.trn_cir_i(context, t), lib.trn_cir_q(context, t)) for t in range(min(period, 1024))]
    passes = lib.trn_trace(context, TRACE_PASSES)
    lib.trn_free(context)
    return {"code": words[0] & 0xF, "words": words, "done": bool(done), "model": values, "passes": passes}


def model_jobs(case, truths, workdir, indices):
    import numpy as np
    stim = np.fromfile(os.path.join(workdir, "stim.bin"), dtype="<i2").reshape(-1, 2)
    return [(segment_image(case, truths[n]), stim[truths[n]["offset"]:truths[n]["offset"] + truths[n]["length"]],
             case.get("sts_commit", True)) for n in indices]


def model_reports(case, truths, workdir):
    """Reports of every segment from the reference model alone, in place of the simulation."""
    jobs = model_jobs(case, truths, workdir, range(len(truths)))
    with concurrent.futures.ProcessPoolExecutor(max_workers=JOBS) as pool:
        return list(pool.map(model_attempt, jobs))


def generate(case, workdir):
    """Generate stim.bin and truth.json, one segment per attempt."""
    os.makedirs(workdir, exist_ok=True)
    segments = trn_gen.expand_segments(case)
    truths = []
    chunks = []
    offset = 0
    import numpy as np
    bound = None
    if "detect" in case.get("checks", {}):
        import trn_detect_calc
        bound = trn_detect_calc.IdealBound()
        case["_bound"] = bound
    for index, segment in enumerate(segments):
        seed = segment.get("group_seed", index + 1)
        frame = segment.get("frame") or {}
        if frame.get("residual_at") == "nco_load":
            plain = {k: v for k, v in segment.items() if k != "frame"}
            plain["frame"] = {k: v for k, v in frame.items() if k != "residual_hz"}
            samples, truth = trn_gen.build_segment(plain, seed)
            truth["regs"] = {str(k): v for k, v in trn_gen.frame_registers(plain["frame"], truth).items()}
            load = model_nco_load_index(case, samples, truth)
            if load > 0:
                frame["residual_sample"] = load
            else:
                frame.pop("residual_hz", None)
        parts = {}
        samples, truth = trn_gen.build_segment(segment, seed, parts)
        truth["offset"] = offset
        truth["segment"] = index
        truth["expect"] = segment.get("expect")
        truth["group"] = segment.get("group")
        truth["counter_offset"] = int(frame.get("counter_offset", 0))
        if segment.get("frame") is not None:
            regs = trn_gen.frame_registers(segment["frame"], truth)
            truth["regs"] = {str(k): v for k, v in regs.items()}
        if "next" in truth:
            regs = trn_gen.frame_registers(segment["next"]["frame"], truth["next"])
            truth["next"]["regs"] = {str(k): v for k, v in regs.items()}
        if segment.get("probe_origin"):
            origin, sfd_index = model_probe(case, samples, truth)
            truth["model_origin"] = origin
            if sfd_index > 0:
                truth["model_sfd_pass"] = int(round((sfd_index - origin) / float(truth["P"])))
        if "sfd_timeout_at" in segment:
            sfd_pass = model_sfd_pass(case, samples, truth)
            if sfd_pass is None:
                raise ValueError("segment %d: the model declares no SFD" % index)
            image = number(case.get("regs", {}).get("SFD_CFG", RESET_VALUES[REGS["SFD_CFG"]]))
            timeout = sfd_pass + int(segment["sfd_timeout_at"])
            truth["regs"][str(REGS["SFD_CFG"])] = (image & ~0xFFF) | timeout
            truth["sfd_pass"] = sfd_pass
            print("segment %d: the model declares the SFD in pass %d, SFD_CFG.TIMEOUT %d"
                  % (index, sfd_pass, timeout), flush=True)
        if bound is not None and truth["frame"]:
            bound.add_frame(samples, parts["signal"], truth)
        elif bound is not None:
            bound.add_window(samples, truth)
        chunks.append(trn_gen.to_stim(samples))
        offset += truth["length"]
        truths.append(truth)
        if "keep_analog" in case:
            np.save(os.path.join(workdir, "analog_%d.npy" % index), samples)
    stim = np.concatenate(chunks)
    stim.tofile(os.path.join(workdir, "stim.bin"))
    with open(os.path.join(workdir, "truth.json"), "w") as handle:
        json.dump(truths, handle, indent=1)
    return truths


# Testbench script

def segment_words(truths, token):
    index = int(token.split(":")[1])
    return "%d %d" % (truths[index]["offset"], truths[index]["length"])


def flip_sample(truths, token):
    """Sample, from the segment start, half a pass after coherent pass PASS has passed tap TAP.

    A word planted there is read first by pass PASS + 1, and the half pass
    keeps the planting clear of any pipeline latency of the read. PASS "sfd"
    is the pass in which the model declares the SFD, so the test pass reads it,
    and "sfd+1" plants it after the test pass has read the tap, so that the
    first-path reads meet it first.
    """
    _, index, number, tap = token.split(":")
    truth = truths[int(index)]
    if truth.get("model_origin", 0) <= 0:
        raise ValueError("segment %s has no coherent origin from the model" % index)
    if number.startswith("sfd"):
        if "model_sfd_pass" not in truth:
            raise ValueError("segment %s has no SFD in the model" % index)
        number = truth["model_sfd_pass"] + int(number[3:] or 0)
    return str(truth["model_origin"] + int(number) * truth["P"] + int(tap) + truth["P"] // 2)


def build_script(case, truths):
    lines = []
    tb = case.get("tb", {})
    tready = tb.get("tready", "random")
    lines.append("tready %d" % (-1 if tready == "random" else int(tready)))
    lines.append("pstrb_random %d" % int(tb.get("pstrb_random", 0)))
    lines.append("idle_noise %d" % int(round(1000 * float(tb.get("idle_noise", 0.0)))))
    image = dict(RESET_VALUES)
    for addr, value in sorted(RESET_VALUES.items()):
        lines.append("reset_value %d %d" % (addr, value))

    def write(addr, value):
        if image.get(addr) != value:
            lines.append("write %d %d" % (addr, value))
            image[addr] = value

    # Common configuration
    regs = case.get("regs", {})
    for name, value in regs.items():
        write(REGS[name], number(value))
    timing = number(regs.get("AGC_TIMING", RESET_VALUES.get(REGS["AGC_TIMING"], 0)))
    lines.append("settle %d" % ((timing >> 16) & 0xFF))
    if "ctrl" in tb:
        lines.append("ctrl %d" % number(tb["ctrl"]))

    if "steps" in case:
        steps = list(case["steps"])
        if case.get("register_sweep"):
            steps = register_sweep(number(case.get("seed", 1))) + steps
        if "host_traffic" in case:
            steps = host_traffic(case["host_traffic"], len(truths), number(case.get("seed", 1))) + steps
        if "next_frame_draws" in case:
            steps = next_frame_draws(len(truths)) + steps
        for step in steps:
            words = []
            for token in step.split():
                if token.startswith("seg:"):
                    token = segment_words(truths, token)
                elif token.startswith("flip_at:"):
                    token = flip_sample(truths, token)
                elif token.startswith("0x"):
                    token = str(int(token, 16))
                words.append(token)
            step = " ".join(words)
            if step.startswith("reset") or step.startswith("abort_reset"):
                image = dict(RESET_VALUES)
            if step.startswith("load_next "):
                truth = truths[int(step.split()[1])]
                next_regs = truth["next"]["regs"]
                for addr, value in next_regs.items():
                    write(int(addr), value)

                # Registers that only the first frame's attempt changes go back to the case value
                for addr in truth.get("regs", {}):
                    if addr not in next_regs:
                        write(int(addr), segment_image(case, {})[int(addr)])
                continue
            if step.startswith("frame_regs "):
                truth = truths[int(step.split()[1])]
                for addr, value in truth.get("regs", {}).items():
                    if str(addr) not in [str(k) for k in regs]:
                        write(int(addr), value)
                if case.get("sts_commit", True):
                    lines.append("write %d 1" % REGS["STS_COMMIT"])
                continue
            lines.append(step)
    else:
        for index, truth in enumerate(truths):
            for addr, value in truth.get("regs", {}).items():
                write(int(addr), value)
            if case.get("sts_commit", True):
                lines.append("write %d 1" % REGS["STS_COMMIT"])
            lines.append("arm %d %d" % (truth["offset"], truth["length"]))
            timeout = int(case.get("report_timeout", 3 * truth["length"] // 3 + 200000))
            lines.append("wait_reports %d %d" % (index + 1, timeout))
            if case.get("cir") and expected_codes(truth) == [0]:
                lines.append("check_cir")
            if case.get("sts", case.get("cir")) and (truth.get("expect") or {}).get("sts", True):
                lines.append("check_sts")
            if case.get("pld_status"):
                lines.append("check_pld_status")
    lines.append("end")
    return lines


def strobe_mask(strobe):
    return sum(0xFF << (8 * b) for b in range(4) if strobe >> b & 1)


def register_sweep(seed):
    """Steps that check every register of the interface table: reset value, access type, byte strobes and PSLVERR."""
    import random
    rng = random.Random(seed)
    regs = trn_reg_table.registers()
    listed = {reg.offset for reg in regs}
    steps = ["note reset values of %d registers" % len(regs)]
    steps += ["read %d %d %d" % (reg.offset, reg.reset, 0xFFFFFFFF) for reg in regs]

    # Code chips stop at 126, because FRAME.L allows 127 chips at most
    frame_l = next(f for f in next(r for r in regs if r.name == "FRAME").fields if f["name"] == "L")
    chips = (1 << frame_l["width"]) - 1

    steps.append("note read/write fields with random data and strobes")
    for reg in regs:
        writable = reg.field_mask("RW")
        if re.match(r"CODE\d+$", reg.name):
            first_chip = 16 * int(reg.name[4:])
            writable &= (1 << 2 * max(0, min(16, chips - first_chip))) - 1
        if not writable:
            continue
        value = reg.reset
        for strobe in [0, 15] + [rng.randint(1, 14) for _ in range(3)]:
            data = rng.getrandbits(32) & ~reg.field_mask("W1P")
            steps.append("write_strb %d %d %d" % (reg.offset + rng.randint(0, 3), data, strobe))
            value = (value & ~strobe_mask(strobe)) | (data & strobe_mask(strobe))
            steps.append("read %d %d %d" % (reg.offset + rng.randint(0, 3), value & writable, 0xFFFFFFFF))
        steps.append("write_strb %d %d 15" % (reg.offset, reg.reset))

    steps.append("note read-only registers refuse writes")
    for reg in regs:
        if reg.access == "RO":
            for strobe in (15, 0, rng.randint(1, 14)):
                steps.append("write_strb_err %d %d %d" % (reg.offset, rng.getrandbits(32), strobe))
            steps.append("read %d %d %d" % (reg.offset, reg.reset, 0xFFFFFFFF))

    steps.append("note write-one-to-pulse and write-one-to-clear bits")
    by_name = {reg.name: reg for reg in regs}
    commit = by_name["STS_COMMIT"].offset
    ctrl = by_name["CTRL"].offset
    status = by_name["STATUS"].offset
    sts_status = by_name["STS_STATUS"].offset
    irq_status = by_name["IRQ_STATUS"].offset
    steps += ["write_strb %d 1 14" % commit, "read %d 0 1" % sts_status,
              "write_strb %d %d 1" % (commit, 0xFFFFFFFE), "read %d 0 1" % sts_status,
              "write_strb %d 1 1" % commit, "read %d 0 4294967295" % commit, "read %d 1 1" % sts_status,
              "write_strb %d 1 14" % ctrl, "read %d 0 4294967295" % status,
              "write_strb %d 3 15" % ctrl, "read %d 0 4294967295" % status,
              "write_strb %d 6 15" % ctrl, "read %d 0 4294967295" % status,
              "read %d 0 4294967295" % ctrl,
              "write_strb %d %d 15" % (irq_status, 0xFFFFFFFF), "read %d 0 4294967295" % irq_status]

    steps.append("note unlisted addresses in the register block")
    for offset in range(0, 0x100, 4):
        if offset not in listed:
            steps.append("read_err %d" % (offset + rng.randint(0, 3)))
            steps.append("write_strb_err %d %d %d" % (offset, rng.getrandbits(32), rng.randint(0, 15)))

    steps.append("note addresses outside the register block and the windows")
    for low, high in ((0x100, 0xFFF), (0x1800, 0x1FFF)):
        for addr in [low, high & ~3] + [rng.randrange(low, high + 1) for _ in range(6)]:
            steps.append("read_err %d" % addr)
            steps.append("write_strb_err %d %d %d" % (addr, rng.getrandbits(32), rng.randint(0, 15)))

    steps.append("note writes to the windows, and reads of taps at or above P after reset")
    for low, high in ((0x1000, 0x17FF), (0x2000, 0x3FFF)):
        for addr in [low, high & ~3] + [rng.randrange(low, high + 1) for _ in range(6)]:
            steps.append("write_strb_err %d %d %d" % (addr, rng.getrandbits(32), rng.randint(0, 15)))
    frame = by_name["FRAME"].reset
    period = 2 * (frame & 0x7F) * (16 if frame >> 8 & 1 else 4)
    for tap in [period, 1023] + [rng.randrange(period, 1024) for _ in range(4)]:
        steps.append("read %d 0 4294967295" % (0x2000 + 8 * tap + 4 * rng.randint(0, 1)))

    steps.append("note every register back at its reset value")
    steps += ["read %d %d %d" % (reg.offset, reg.reset | (1 if reg.offset == sts_status else 0), 0xFFFFFFFF)
              for reg in regs]
    return steps


def host_traffic(rule, attempts, seed):
    """Steps that arm every segment and issue random APB reads, window reads, strobed writes and aborts meanwhile.

    The last attempt is never aborted, so that both windows can be compared with the model after it.
    """
    import random
    rng = random.Random(seed)
    regs = trn_reg_table.registers()
    irq_enable = next(r.offset for r in regs if r.name == "IRQ_ENABLE")
    steps = []
    for index in range(attempts):
        steps += ["frame_regs %d" % index, "arm seg:%d" % index]
        for _ in range(rng.randint(rule.get("min_ops", 20), rule.get("max_ops", 60))):
            kind = rng.random()
            if kind < 0.3:
                steps.append("read_any %d" % (rng.choice(regs).offset + rng.randint(0, 3)))
            elif kind < 0.5:
                steps.append("read_any %d" % (0x2000 + 4 * rng.randrange(2048)))
            elif kind < 0.7:
                steps.append("read_any %d" % (0x1000 + 4 * rng.randrange(512)))
            elif kind < 0.8:
                steps.append("write_strb %d %d %d" % (irq_enable, rng.getrandbits(6), rng.randint(0, 15)))
            else:
                steps.append("wait_cycles %d" % rng.randint(1, rule.get("max_gap", 300)))
        if index < attempts - 1 and rng.random() < rule.get("abort", 0.0):
            steps.append("abort 16")
        steps.append("wait_reports %d 300000" % (index + 1))
    return steps


def next_frame_draws(attempts):
    """Steps that play every segment as a failed frame followed by the next frame, one draw each.

    The next frame's key and counter are written during the failed attempt and
    committed on word 0 of every error report, so every automatic re-arm takes
    a fresh set. After the segment the receiver is stopped, so that every draw
    starts from an arm of its own.
    """
    steps = []
    for index in range(attempts):
        steps += ["note draw %d" % index, "ctrl 256", "frame_regs %d" % index, "arm seg:%d" % index,
                  "load_next %d" % index, "commit_on_error 1", "wait_play 300000",
                  "wait_cycles 6000", "commit_on_error 0", "ctrl 0", "abort 16", "wait_cycles 200", "drain"]
    return steps


def codes_match(pattern, got):
    """Report codes against a list of expected codes.

    An entry "A|B" takes either code, "A+" one or more and "A*" none or more.
    """
    if not pattern:
        return not got
    entry = pattern[0]
    if isinstance(entry, list):
        entry = "|".join(str(c) for c in entry)
    entry = str(entry)
    repeat = entry.endswith("+") or entry.endswith("*")
    choices = [code_number(c) if not c.isdigit() else int(c) for c in entry.rstrip("+*").split("|")]
    if entry.endswith("*") and codes_match(pattern[1:], got):
        return True
    if not got or got[0] not in choices:
        return False
    if repeat and codes_match(pattern, got[1:]):
        return True
    return codes_match(pattern[1:], got[1:])


def expected_codes(truth):
    expect = truth.get("expect") or {}
    if "code" in expect:
        codes = expect["code"]
        return [code_number(c) for c in (codes if isinstance(codes, list) else [codes])]
    return [0] if truth["frame"] else [1]


# Simulation and log

def stimulus_plusargs(case, truths):
    """Counter offsets of the frames by attempt, for the cover points that the receiver cannot see."""
    if "steps" in case:
        return []
    return ["+counter_offset_%d=%d" % (index, truth["counter_offset"])
            for index, truth in enumerate(truths) if truth.get("counter_offset")]


def run_sim(case, workdir, script, extra=()):
    path = os.path.join(workdir, "tb_script.txt")
    with open(path, "w") as handle:
        handle.write("\n".join(script) + "\n")
    seed = number(case.get("seed", 1))
    watchdog = int(case.get("tb", {}).get("watchdog", 4000000))
    args = [SIM, "+script=" + path, "+stim=" + os.path.join(workdir, "stim.bin"), "+watchdog=%d" % watchdog,
            "+verilator+rand+reset+2", "+verilator+seed+%d" % (seed % 1000000 + 1), "+trn_ram_seed=%d" % seed,
            "+tready_seed=%d" % (seed % 1000000 + 1),
            "+verilator+error+limit+1000"] + list(extra) + os.environ.get("TRN_TB_PLUSARGS", "").split()
    log_path = os.path.join(workdir, "sim.log")
    start = time.time()
    with open(log_path, "w") as log:
        result = subprocess.run(args, stdout=log, stderr=subprocess.STDOUT, cwd=workdir)
    with open(log_path) as handle:
        text = handle.read()
    return result.returncode, text, time.time() - start


def parse_log(text):
    reports = []
    for match in re.finditer(r"^REPORT (\d+) cycle (\d+) code (\d+) state (\d+) words((?: [0-9a-f]{8})+)", text, re.M):
        words = [int(w, 16) for w in match.group(5).split()]
        reports.append({"cycle": int(match.group(2)), "code": int(match.group(3)), "state": int(match.group(4)),
                        "words": words})
    errors = re.findall(r"^(?:ERROR .*|%Error.*|.*Assertion failed.*)$", text, re.M)
    done = re.search(r"^TB_DONE cycles (\d+) reports (\d+(?: \d+)*) errors (\d+)", text, re.M)
    return reports, errors, done


def timestamp(words):
    return ((words[5] & 0xFF) << 32) | words[4]


def arm_time(words):
    return ((words[3] & 0xFF) << 32) | words[2]


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def truth_error_cm(words, truth):
    """Timestamp error of a report against the generator's ranging marker."""
    truth_ts = arm_time(words) + 64 * truth["marker"]
    return (wrap40(timestamp(words) - int(math.floor(truth_ts))) - (truth_ts - math.floor(truth_ts))) * TIME_UNIT_CM


def carrier_residual_hz(words, truth):
    """Carrier offset left after the coarse estimate of report word 3, in Hz."""
    offset = truth["ppm"] * 1e-6 * trn_gen.CARRIER + truth.get("residual_hz", 0.0)
    estimate = signed(words[3] >> 8, 24) / float(1 << 24) * trn_gen.SAMPLE_RATE
    return offset - estimate


def wrap40(value):
    value %= 1 << 40
    return value - (1 << 40) if value >= 1 << 39 else value


# Judgement

def judge(case, truths, reports, log):
    """Checks against the truth. Returns a list of failure strings and a list of figures."""
    failures = []
    figures = []
    checks = case.get("checks", {})
    default_flow = "steps" not in case

    if default_flow and len(reports) != len(truths):
        failures.append("%d reports for %d attempts" % (len(reports), len(truths)))
    if "expect_reports" in case:
        got = [r["code"] for r in reports]
        if not codes_match(case["expect_reports"], got):
            failures.append("report codes %s, expected %s" % (got, case["expect_reports"]))

    if "expect_states" in case:
        got = [r["state"] for r in reports]
        if got != case["expect_states"]:
            failures.append("report states %s, expected %s" % (got, case["expect_states"]))

    if checks.get("zero_fields"):
        for number_in_log, report in enumerate(reports):
            failures += unreached_fields(number_in_log, report)

    errors_cm = []
    by_group = {}
    if default_flow:
        for report, truth in zip(reports, truths):
            codes = expected_codes(truth)
            if checks.get("codes", True) and codes and report["code"] not in codes:
                failures.append("segment %d: code %d, expected %s" % (truth["segment"], report["code"], codes))
            failures += judge_payload(report, truth)
            if report["code"] != 0 or not truth["frame"] or (truth.get("expect") or {}).get("timestamp") is False:
                continue
            errors_cm.append(truth_error_cm(report["words"], truth))
            by_group.setdefault(truth.get("group"), []).append((truth["delay"], timestamp(report["words"]),
                                                                 arm_time(report["words"])))

    # Cases with their own steps and one attempt per segment check every payload in order
    if not default_flow and checks.get("payload_in_order"):
        if len(reports) != len(truths):
            failures.append("%d reports for %d segments" % (len(reports), len(truths)))
        for report, truth in zip(reports, truths):
            failures += judge_payload(report, truth)

    tolerance = checks.get("timestamp_cm")
    if tolerance is not None:
        worst = max((abs(e) for e in errors_cm), default=0.0)
        figures.append("worst timestamp error %.2f cm over %d frames" % (worst, len(errors_cm)))
        if worst > tolerance:
            failures.append("timestamp error %.2f cm above %.2f cm" % (worst, tolerance))

    if "sts_timestamp_cm" in checks:
        sts_errors = []
        for report, truth in zip(reports, truths):
            if report["code"] != 0 or not truth["frame"]:
                continue
            words = report["words"]
            truth_ts = arm_time(words) + 64 * truth["marker"]
            sts_ts = ((words[11] & 0xFF) << 32) | words[10]
            error = (wrap40(sts_ts - int(math.floor(truth_ts))) - (truth_ts - math.floor(truth_ts))) * TIME_UNIT_CM
            sts_errors.append(error)
            figures.append("segment %d at %+.1f ppm: STS timestamp %+.2f cm, preamble timestamp %+.2f cm from the truth"
                           % (truth["segment"], truth["ppm"], error, truth_error_cm(words, truth)))
        worst = max((abs(e) for e in sts_errors), default=0.0)
        if not sts_errors:
            failures.append("no STS timestamp to measure")
        elif worst > checks["sts_timestamp_cm"]:
            failures.append("STS timestamp error %.2f cm above %.2f cm" % (worst, checks["sts_timestamp_cm"]))

    if checks.get("one_sample"):
        broken = 0
        compared = 0
        for group, entries in by_group.items():
            entries.sort()
            base_delay, base_ts, base_arm = entries[0]
            for delay, ts, arm in entries[1:]:
                compared += 1
                moved = wrap40((ts - arm) - (base_ts - base_arm))
                if moved != 64 * round(delay - base_delay):
                    broken += 1
                    if broken <= 5:
                        failures.append("group %s: delay %+g moved the timestamp by %d" % (group, delay - base_delay,
                                                                                           moved))
        figures.append("one-sample property held on %d of %d delayed frames" % (compared - broken, compared))
        if compared == 0:
            failures.append("no frame pair to compare")

    if "abort_max" in checks:
        values = [int(v) for v in re.findall(r"^ABORT_IDLE (-?\d+)", log, re.M)]
        figures.append("abort to idle %s cycles" % values)
        if not values or max(values) > checks["abort_max"]:
            failures.append("abort to idle %s, limit %d" % (values, checks["abort_max"]))
        if "aborts" in checks and len(values) != checks["aborts"]:
            failures.append("%d aborts measured, expected %d" % (len(values), checks["aborts"]))

    if "rearm_max" in checks:
        values = [int(v) for v in re.findall(r"^REARM (-?\d+)", log, re.M)]
        figures.append("re-arm after the error report %s cycles" % values)
        if not values or max(values) > checks["rearm_max"]:
            failures.append("re-arm %s, limit %d" % (values, checks["rearm_max"]))
        if "rearms" in checks and len(values) != checks["rearms"]:
            failures.append("%d re-arms measured, expected %d" % (len(values), checks["rearms"]))

    if "rearm_outcome" in checks:
        rule = checks["rearm_outcome"]
        values = [int(v) for v in re.findall(r"^REARM_OUTCOME (-?\d+)", log, re.M)]
        first = values[:rule.get("first", len(values))]
        figures.append("re-arm after the acquisition timeout %s cycles" % values)
        if not first or max(first) > rule["max"]:
            failures.append("re-arm after the timeout %s, limit %d for the first %d" % (values, rule["max"], len(first)))
        if "count" in rule and len(values) != rule["count"]:
            failures.append("%d re-arms after a timeout, expected %d" % (len(values), rule["count"]))

    if "gain_steps" in checks:
        for report, truth in zip(reports, truths):
            steps = (report["words"][1] >> 8) & 0xFF
            figures.append("segment %d: %d gain steps, %d symbols" % (truth["segment"], steps,
                                                                       report["words"][9] >> 16))
            if steps != checks["gain_steps"]:
                failures.append("segment %d: %d gain steps, the case needs %d" % (truth["segment"], steps,
                                                                                  checks["gain_steps"]))

    if "max_gain_steps" in checks:
        for report, truth in zip(reports, truths):
            steps = (report["words"][1] >> 8) & 0xFF
            figures.append("segment %d: %d gain steps" % (truth["segment"], steps))
            if steps > checks["max_gain_steps"]:
                failures.append("segment %d: %d gain steps, at most %d allowed" % (truth["segment"], steps,
                                                                                  checks["max_gain_steps"]))

    if "min_gain_steps" in checks:
        for report, truth in zip(reports, truths):
            steps = (report["words"][1] >> 8) & 0xFF
            if report["code"] == 0 and steps < checks["min_gain_steps"]:
                failures.append("segment %d: %d gain steps, the case needs %d" % (truth["segment"], steps,
                                                                                  checks["min_gain_steps"]))

    if "search_gain_steps" in checks:
        steps = [(r["words"][1] >> 8) & 0xFF for r in reports]
        figures.append("gain steps per attempt %s" % sorted(set(steps)))
        if not steps or min(steps) < checks["search_gain_steps"]:
            failures.append("fewest gain steps %s, the case needs %d in every attempt"
                            % (min(steps) if steps else None, checks["search_gain_steps"]))

    if "rearm_after_packet" in checks:
        rule = checks["rearm_after_packet"]
        arms = {int(n): int(c) for n, c in re.findall(r"^ARM_CYCLE (\d+) (-?\d+)", log, re.M)}
        packet = rule["packet"]
        if packet < len(reports) and rule["attempt"] in arms:
            value = arms[rule["attempt"]] - reports[packet]["cycle"]
            figures.append("re-arm %d cycles after word 0 of report %d left" % (value, packet))
            if value != rule["cycles"]:
                failures.append("re-arm %d cycles after word 0 of report %d left, expected %d"
                                % (value, packet, rule["cycles"]))
        else:
            failures.append("no re-arm of attempt %d or no report %d" % (rule["attempt"], packet))

    if checks.get("aborted_no_payload"):
        for index, report in enumerate(reports):
            words = report["words"]
            if report["code"] == CODE_NAMES["ABORTED"] and (len(words) != 16 or words[0] >> 16 & 0xFF
                                                             or words[15] >> 16 & 0xFF):
                failures.append("aborted report %d: %d words, word 0 %08x, word 15 %08x"
                                % (index, len(words), words[0], words[15]))

    if "report_states" in checks:
        states = [r["state"] for r in reports]
        if states != checks["report_states"]:
            failures.append("report states %s, expected %s" % (states, checks["report_states"]))

    if checks.get("reset_access"):
        if not re.search(r"^RESET_ACCESS", log, re.M):
            failures.append("access after reset not completed")

    if "candidates" in checks:
        figures += judge_candidates(reports, log, checks["candidates"], failures)
    if "preamble_check" in checks:
        figures += judge_preamble_check(reports, log, checks["preamble_check"], failures)
    if "next_frame" in checks:
        figures += judge_next_frame(truths, reports, checks["next_frame"], failures)
    if "next_frame_missed" in checks:
        figures += measure_next_frame(truths, reports, log, checks["next_frame_missed"], failures)
    if "pull_in_hz" in checks:
        figures += measure_pull_in(truths, reports, checks["pull_in_hz"], checks.get("pull_in_cm", 30.0), failures)
    if "noise_success" in checks:
        figures += measure_noise_success(truths, reports, checks["noise_success"], failures)
    if "detect" in checks:
        figures += measure_detection(case, truths, reports, log, checks["detect"], failures)
    if checks.get("detected"):
        figures += judge_detected(case, truths, reports, log, failures)
    if "timing" in checks:
        figures += measure_timing(case, truths, reports, errors_cm, checks["timing"], failures)
    if "carrier" in checks:
        figures += measure_carrier(truths, reports, checks["carrier"], failures)
    if "integrity" in checks:
        figures += measure_integrity(reports, checks["integrity"], failures, truths)
        figures += integrity_losses(truths, reports)
    if "payload_received" in checks:
        figures += measure_payload(reports, truths, checks["payload_received"], failures)
    return failures, figures


def model_coherent(log):
    """Coherent passes, commits and detection candidates of the model by report number."""
    return {int(m[0]): [int(v) for v in m[1:]] for m in
            re.findall(r"^MODEL_COHERENT (\d+) passes (-?\d+) commits (-?\d+) candidates (-?\d+) failed (-?\d+)",
                       log, re.M)}


def judge_candidates(reports, log, rule, failures):
    """Search restarts of the RTL against the candidates that the model logs, one restart each."""
    model = model_coherent(log)
    restarts = len(re.findall(r"^ACQ_RESTART ", log, re.M))
    candidates = sum(entry[2] for entry in model.values())
    rejected = sum(entry[3] for entry in model.values())
    figures = ["%d search restarts, %d candidates logged by the model, %d of them rejected"
               % (restarts, candidates, rejected)]
    if len(model) != len(reports):
        failures.append("model candidates of %d of %d reports" % (len(model), len(reports)))
    if restarts != candidates:
        failures.append("%d search restarts, the model logs %d candidates" % (restarts, candidates))
    for number, report in enumerate(reports):
        if report["code"] == 0 and number in model:
            figures.append("report %d: received after %d rejected candidates" % (number, model[number][3]))
            if model[number][3] < rule.get("min_failed_ok", 0):
                failures.append("report %d: received after %d rejected candidates, the case needs %d"
                                % (number, model[number][3], rule["min_failed_ok"]))
    return figures


def judge_preamble_check(reports, log, rule, failures):
    """Every SFD timeout, or those of the listed reports, ends within a few coherent passes and commits."""
    model = model_coherent(log)
    figures = []
    ended = 0
    max_commits = rule.get("max_commits", 1)
    for number, report in enumerate(reports):
        if "reports" in rule and number not in rule["reports"]:
            continue
        if report["code"] != CODE_NAMES["SFD_TIMEOUT"]:
            if "reports" in rule:
                failures.append("report %d: code %d, expected the SFD timeout" % (number, report["code"]))
            continue
        if number not in model:
            failures.append("report %d: no model passes" % number)
            continue
        ended += 1
        passes, commits = model[number][0], model[number][1]
        figures.append("report %d: SFD timeout after %d coherent passes, %d committed" % (number, passes, commits))
        if passes > rule["max_passes"] or commits > max_commits:
            failures.append("report %d: SFD timeout after %d passes with %d commits, at most %d passes and %d commits"
                            % (number, passes, commits, rule["max_passes"], max_commits))
    if ended == 0:
        failures.append("no attempt ended by the preamble check")
    return figures


def next_frame_error_cm(first, report, truth):
    """Timestamp error of a report against the next frame's marker, from the arm time of the segment's first attempt."""
    truth_ts = arm_time(first["words"]) + 64 * truth["next"]["marker"]
    return (wrap40(timestamp(report["words"]) - int(math.floor(truth_ts)))
            - (truth_ts - math.floor(truth_ts))) * TIME_UNIT_CM


def judge_next_frame(truths, reports, rule, failures):
    """The last report of a one-segment case must be the next frame's success, stamped near its marker."""
    truth = truths[0]
    if not reports or reports[-1]["code"] != CODE_NAMES["OK"] or not reports[-1]["words"][1] & 1:
        failures.append("next frame not received: report codes %s" % [r["code"] for r in reports])
        return []
    error = next_frame_error_cm(reports[0], reports[-1], truth)
    figure = ("next frame received in attempt %d, %.0f samples after the last pulse of the first frame, timestamp "
              "%+.2f cm from its marker" % (len(reports) - 1, truth["next"]["after"], error))
    if abs(error) > rule.get("timestamp_cm", 15.0):
        failures.append("next frame timestamp %.2f cm from its marker" % error)
    return [figure]


def measure_next_frame(truths, reports, log, rule, failures):
    """Draws in which the next frame is not received, from the reports between the draw notes of the log."""
    chunks = re.split(r"^NOTE draw \d+$", log, flags=re.M)[1:]
    missed = 0
    codes = {}
    names = {number: name for name, number in CODE_NAMES.items()}
    if len(chunks) != len(truths):
        failures.append("%d draws in the log for %d segments" % (len(chunks), len(truths)))
        return []
    for truth, chunk in zip(truths, chunks):
        drawn = parse_log(chunk)[0]
        received = False
        for report in drawn:
            name = names.get(report["code"], str(report["code"]))
            codes[name] = codes.get(name, 0) + 1
            if (drawn and report["code"] == CODE_NAMES["OK"] and report["words"][1] & 1
                    and abs(next_frame_error_cm(drawn[0], report, truth)) <= rule.get("timestamp_cm", 30.0)):
                received = True
        missed += not received
    label = rule.get("label", "")
    figures = ["next frame missed %d of %d at %d samples%s" % (missed, len(truths), rule["after"],
                                                               " " + label if label else ""),
               "report codes over the draws: %s" % ", ".join("%s %d" % item for item in sorted(codes.items()))]
    if missed > rule.get("max", 0):
        failures.append("next frame missed in %d of %d draws, at most %d allowed" % (missed, len(truths),
                                                                                    rule.get("max", 0)))
    return figures


def unreached_fields(number_in_log, report):
    """First-path and STS fields must read zero for an outcome that does not carry them."""
    carried = (CODE_NAMES["OK"], CODE_NAMES["STS_QUALITY"], CODE_NAMES["PATH_MISMATCH"], CODE_NAMES["LENGTH"],
               CODE_NAMES["CRC"])
    if report["code"] in carried:
        return []
    words = report["words"]
    masks = {1: 0x5, 4: 0xFFFFFFFF, 5: 0xFF, 6: 0xFFFFFFFF, 7: 0xFFFFFFFF, 8: 0xFFFFFFFF, 9: 0xFFFF,
             10: 0xFFFFFFFF, 11: 0xFFFF00FF, 12: 0xFFFFFFFF, 13: 0xFFFFFFFF, 14: 0xFFFFFFFF, 15: 0xFFFF}
    if report["code"] == CODE_NAMES["PRE_QUALITY"]:
        masks[6] = 0xFFFF
    return ["report %d (code %d): word %d is %08x, its first-path fields must read zero"
            % (number_in_log, report["code"], k, words[k]) for k, mask in sorted(masks.items()) if words[k] & mask]


def payload_octets(words):
    """Payload octets that follow the 16 report words, first octet in bits [7:0]."""
    count = (words[0] >> 16) & 0xFF
    return [(words[16 + k // 4] >> (8 * (k % 4))) & 0xFF for k in range(count) if 16 + k // 4 < len(words)]


def judge_payload(report, truth):
    """The payload of a report against the octets the generator sent."""
    payload = truth.get("payload")
    words = report["words"]
    octets = payload_octets(words)
    segment = truth["segment"]
    frame_reg = int(truth.get("regs", {}).get(str(REGS["FRAME"]), 0))
    if truth.get("frame") and not (frame_reg >> 24) & 1:
        if octets or len(words) != 16 or (words[15] >> 16) & 0xFF:
            return ["segment %d: payload fields in a report with PLD_EN clear" % segment]
        return []
    if payload is None:
        return ["segment %d: %d payload octets from a frame without payload" % (segment, len(octets))] if octets else []
    if report["code"] == CODE_NAMES["OK"]:
        if octets != payload["data"] or len(words) != 16 + (len(payload["data"]) + 3) // 4:
            return ["segment %d: payload of %d octets in %d words differs from the %d octets sent"
                    % (segment, len(octets), len(words) - 16, len(payload["data"]))]
        if (words[15] >> 16) & 0xFF != payload["length_octet"]:
            return ["segment %d: length octet %d in word 15, %d sent" % (segment, (words[15] >> 16) & 0xFF,
                                                                        payload["length_octet"])]
    elif report["code"] in (CODE_NAMES["LENGTH"], CODE_NAMES["CRC"]):
        received = (words[15] >> 16) & 0xFF
        if octets or len(words) != 16:
            return ["segment %d: error report followed by %d words" % (segment, len(words) - 16)]
        if (received > 127) != (report["code"] == CODE_NAMES["LENGTH"]):
            return ["segment %d: length octet %d in word 15 with outcome %d" % (segment, received, report["code"])]

        # A frame sent with the error must report the length octet sent, while
        # noise can turn any frame into an error with another length octet
        sent_error = payload["length_octet"] > 127 or not payload["crc_ok"]
        if sent_error and received != payload["length_octet"]:
            return ["segment %d: length octet %d in word 15, %d sent" % (segment, received, payload["length_octet"])]
    return []


def measure_payload(reports, truths, target, failures):
    """Share of payload frames received with every octet right."""
    received = sum(1 for r, t in zip(reports, truths)
                   if r["code"] == CODE_NAMES["OK"] and t.get("payload") and not judge_payload(r, t))
    codes = sorted(set(r["code"] for r in reports))
    rate = 100.0 * received / max(len(truths), 1)
    if not reports:
        failures.append("no report to measure")
    if rate < target["min_percent"]:
        failures.append("%.1f%% of payload frames received, below %.1f%%" % (rate, target["min_percent"]))
    return ["%d of %d payload frames received with every octet right (%.1f%%), outcome codes %s"
            % (received, len(truths), rate, codes)]


def integrity_counts(reports):
    """Frames flagged, that is ended in any report but success, split into the STS checks and earlier errors."""
    sts_codes = (CODE_NAMES["STS_QUALITY"], CODE_NAMES["PATH_MISMATCH"])
    names = {number: name for name, number in CODE_NAMES.items()}
    flagged = sum(1 for r in reports if r["code"] != CODE_NAMES["OK"])
    by_sts = sum(1 for r in reports if r["code"] in sts_codes)
    earlier = {}
    for r in reports:
        if r["code"] not in sts_codes + (CODE_NAMES["OK"],):
            name = names.get(r["code"], str(r["code"]))
            earlier[name] = earlier.get(name, 0) + 1
    text = ("%d of %d flagged (%.1f%%): %d by the STS checks (%d STS quality, %d path mismatch), %d by earlier errors%s"
            % (flagged, len(reports), 100.0 * flagged / max(len(reports), 1), by_sts,
               sum(1 for r in reports if r["code"] == CODE_NAMES["STS_QUALITY"]),
               sum(1 for r in reports if r["code"] == CODE_NAMES["PATH_MISMATCH"]), flagged - by_sts,
               " (%s)" % ", ".join("%s %d" % item for item in sorted(earlier.items())) if earlier else ""))
    return flagged, text


def measure_integrity(reports, target, failures, truths=None):
    """Share of frames flagged, with the STS checks and the earlier errors apart."""
    flagged, text = integrity_counts(reports)
    rate = 100.0 * flagged / max(len(reports), 1)
    if not reports:
        failures.append("no report to measure")
    limits = []
    if "min_flagged" in target:
        limits.append("target at least %.0f%%" % target["min_flagged"])
        if rate < target["min_flagged"]:
            failures.append("%.1f%% of frames flagged, below %.1f%%" % (rate, target["min_flagged"]))
    if "max_flagged" in target:
        limits.append("target at most %.0f%%" % target["max_flagged"])
        if rate > target["max_flagged"]:
            failures.append("%.1f%% of frames flagged, above %.1f%%" % (rate, target["max_flagged"]))
    figures = ["%s, %s" % (text, ", ".join(limits) or "no target")]

    # STS peak-to-noise of the frames that reached the check, and the distance of every path mismatch
    checked = sorted((r["words"][14] >> 16) / 256.0 for r in reports
                     if r["code"] in (CODE_NAMES["OK"], CODE_NAMES["STS_QUALITY"], CODE_NAMES["PATH_MISMATCH"]))
    if checked:
        figures.append("STS peak-to-noise of the %d frames checked: 1st percentile %.2f, median %.2f, 99th percentile %.2f"
                       % (len(checked), checked[len(checked) // 100], checked[len(checked) // 2],
                          checked[min(len(checked) - 1, (99 * len(checked)) // 100)]))
    distances = sorted(wrap40(((r["words"][11] & 0xFF) << 32 | r["words"][10]) - timestamp(r["words"]))
                       for r in reports if r["code"] == CODE_NAMES["PATH_MISMATCH"])
    if len(distances) > 10:
        figures.append("STS minus preamble timestamp of the %d path mismatches: %d to %d units, median %d"
                       % (len(distances), distances[0], distances[-1], distances[len(distances) // 2]))
    elif distances:
        figures.append("STS minus preamble timestamp of the path mismatches, units: %s" % distances)

    # Split a lead sweep by the lead of the copy
    if target.get("by_lead") and truths:
        leads = {}
        for report, truth in zip(reports, truths):
            lead = truth.get("early_copy", {}).get("advance", 0.0) * trn_gen.SPEED_OF_LIGHT / trn_gen.SAMPLE_RATE
            leads.setdefault(round(lead, 2), []).append(report)
        for lead in sorted(leads):
            figures.append("lead %.2f m (%.2f samples): %s" % (lead, lead * trn_gen.SAMPLE_RATE / trn_gen.SPEED_OF_LIGHT,
                                                              integrity_counts(leads[lead])[1]))

    # Split a sweep by channel paths, pulse-to-noise amplitude ratio and lead
    if target.get("by_point") and truths:
        points = {}
        for report, truth in zip(reports, truths):
            lead = truth.get("early_copy", {}).get("advance", 0.0) * trn_gen.SPEED_OF_LIGHT / trn_gen.SAMPLE_RATE
            ratio = truth["amplitude"] / truth["noise_rms"]
            points.setdefault((len(truth["paths"]), round(ratio, 1), round(lead, 2)), []).append(report)
        for paths, ratio, lead in sorted(points):
            form = "clean" if lead == 0 else "lead %.2f m (%.2f samples)" % (
                lead, lead * trn_gen.SAMPLE_RATE / trn_gen.SPEED_OF_LIGHT)
            figures.append("%d path%s, pulse-to-noise %.1f, %s: %s" % (
                paths, "s" if paths > 1 else "", ratio, form, integrity_counts(points[paths, ratio, lead])[1]))
    return figures


def integrity_losses(truths, reports):
    """Committed symbols and carrier residual of the frames that end before the STS check."""
    before = (CODE_NAMES["SFD_TIMEOUT"], CODE_NAMES["FALSE_SFD"], CODE_NAMES["PRE_QUALITY"])
    residual = []
    lost_far = 0
    far = 0
    symbols = {}
    for report, truth in zip(reports, truths):
        if not truth["frame"] or report["code"] == CODE_NAMES["ACQ_TIMEOUT"]:
            continue
        value = carrier_residual_hz(report["words"], truth)
        residual.append(value)
        if abs(value) > 40e3:
            far += 1
            lost_far += report["code"] in before
        count = report["words"][9] >> 16
        if count:
            symbols.setdefault(report["code"], []).append(count)
    figures = []
    if residual:
        rms = math.sqrt(sum(v * v for v in residual) / len(residual))
        figures.append("carrier residual after the estimate: rms %.1f kHz over %d acquired frames, %d beyond 40 kHz, "
                       "%d of them ended before the STS check" % (rms / 1e3, len(residual), far, lost_far))
    names = {number: name for name, number in CODE_NAMES.items()}
    for code, counts in sorted(symbols.items()):
        figures.append("%s: %d frames, committed symbols mean %.1f" % (names.get(code, str(code)), len(counts),
                                                                       sum(counts) / float(len(counts))))
    return figures


def detection_counts(truths, codes):
    """Detected and received frames, frames, false acquisitions and windows from outcome codes."""
    timeout = CODE_NAMES["ACQ_TIMEOUT"]
    frames = [c for c, t in zip(codes, truths) if t["frame"]]
    windows = [c for c, t in zip(codes, truths) if not t["frame"]]
    return (sum(1 for c in frames if c != timeout), sum(1 for c in frames if c == CODE_NAMES["OK"]), len(frames),
            sum(1 for c in windows if c != timeout), len(windows))


def coherent_passes(log, reports):
    """Coherent passes of every attempt, from the model trace of the log or from the model's own reports."""
    passes = {number: entry[0] for number, entry in model_coherent(log).items()}
    for number, report in enumerate(reports):
        if "passes" in report:
            passes[number] = report["passes"]
    return passes


def lasting_counts(case, truths, codes, passes):
    """Frames detected and not ended by the preamble check within CHECK_PASSES coherent passes.

    The report does not carry the number of coherent passes, so it comes from
    the model's trace of the same attempt. An SFD timeout within those passes
    is the preamble check's, unless SFD_CFG.TIMEOUT of the attempt ends it
    within them as well. Such an attempt, and one without a trace, cannot be
    told and is counted apart.
    """
    timeout = CODE_NAMES["ACQ_TIMEOUT"]
    kept = ended = unknown = 0
    for number, (code, truth) in enumerate(zip(codes, truths)):
        if not truth["frame"] or code == timeout:
            continue
        if code != CODE_NAMES["SFD_TIMEOUT"]:
            kept += 1
        elif number not in passes or (segment_image(case, truth)[REGS["SFD_CFG"]] & 0xFFF) + 1 <= CHECK_PASSES:
            unknown += 1
        elif passes[number] <= CHECK_PASSES:
            ended += 1
        else:
            kept += 1
    return kept, ended, unknown


def lasting_text(label, kept, ended, unknown, frames):
    return ("%s: detection not ended by the preamble check within %d coherent passes %d of %d frames (%.1f%%), %d ended "
            "by the check%s" % (label, CHECK_PASSES, kept, frames, 100.0 * kept / max(frames, 1), ended,
                                ", %d that the report and the model trace cannot tell" % unknown if unknown else ""))


def judge_detected(case, truths, reports, log, failures):
    """Every frame must be detected and not ended by the preamble check within CHECK_PASSES coherent passes."""
    frames = sum(1 for truth in truths if truth["frame"])
    kept, ended, unknown = lasting_counts(case, truths, [r["code"] for r in reports], coherent_passes(log, reports))
    if kept < frames:
        failures.append("%d of %d frames detected and not ended by the preamble check within %d coherent passes"
                        % (kept, frames, CHECK_PASSES))
    return [lasting_text("RTL", kept, ended, unknown, frames)]


def rate_text(label, detected, received, frames, false, windows):
    return ("%s: detection %d of %d frames (%.1f%%), of which %d received, false acquisition %d of %d noise windows "
            "(%.1f%%)" % (label, detected, frames, 100.0 * detected / max(frames, 1), received, false, windows,
                          100.0 * false / max(windows, 1)))


def measure_detection(case, truths, reports, log, target, failures):
    """RTL and model rates, and the ideal noncoherent detector on the same frames and windows."""
    import trn_detect_calc
    figures = []
    rtl = detection_counts(truths, [r["code"] for r in reports])
    detected, received, frames, false, windows = rtl
    figures.append(rate_text("RTL", *rtl))
    rate = 100.0 * detected / max(frames, 1)
    false_rate = 100.0 * false / max(windows, 1)
    if rate < target.get("min_detect", 99.0):
        failures.append("detection %.1f%% below %.1f%%" % (rate, target.get("min_detect", 99.0)))
    if false_rate > target.get("max_false", 1.0):
        failures.append("false acquisition %.1f%% above %.1f%%" % (false_rate, target.get("max_false", 1.0)))

    # Detections that the preamble check does not end
    passes = coherent_passes(log, reports)
    kept, ended, unknown = lasting_counts(case, truths, [r["code"] for r in reports], passes)
    figures.append(lasting_text("RTL", kept, ended, unknown, frames))
    if unknown:
        failures.append("%d detections that the report and the model trace cannot tell" % unknown)
    if 100.0 * kept / max(frames, 1) < target.get("min_detect", 99.0):
        failures.append("detection not ended by the preamble check %.1f%% below %.1f%%"
                        % (100.0 * kept / max(frames, 1), target.get("min_detect", 99.0)))

    # Model outcomes on the same pins
    model_codes = {int(a): int(c) for a, c in re.findall(r"^MODEL_CODE (\d+) (\d+)", log, re.M)}
    if len(model_codes) != len(truths) or sorted(model_codes) != list(range(len(truths))):
        failures.append("model outcome for %d of %d attempts" % (len(model_codes), len(truths)))
    else:
        codes = [model_codes[n] for n in range(len(truths))]
        equal = sum(1 for r, c in zip(reports, codes) if r["code"] == c)
        figures.append(rate_text("model", *detection_counts(truths, codes))
                       + ", outcome equal to the RTL on %d of %d attempts" % (equal, len(truths)))
        figures.append(lasting_text("model", *lasting_counts(case, truths, codes, passes), frames=frames))

    # Model detections at the true peak early enough for coherent pass 0 to fall in the preamble
    image = dict(RESET_VALUES)
    image.update({REGS[k]: number(v) for k, v in case.get("regs", {}).items()})
    cfo_symbols = (image[REGS["ACQ_CFG"]] >> 16) & 0xF or 1
    detections = {int(a): (int(n), int(p)) for a, n, p in
                  re.findall(r"^MODEL_DETECT (\d+) passes (\d+) peak (-?\d+)", log, re.M)}
    in_time = 0
    on_peak = 0
    for attempt, truth in enumerate(truths):
        if not truth["frame"] or attempt not in detections or detections[attempt][0] == 0:
            continue
        period = truth["P"]
        centre = truth["delay"] + 2 * truth["S"] * (truth["L"] - 1)
        peak = detections[attempt][1]
        if abs((peak - centre + period / 2) % period - period / 2) > 1:
            continue
        on_peak += 1
        last = centre + (truth["preamble"] - 1) * period
        if peak + trn_detect_calc.coherent_shift(period, cfo_symbols) * period <= last + 1:
            in_time += 1
    if len(detections) == len(truths):
        figures.append("model: %d frames detected within one sample of the true peak, %d of them in time for "
                       "coherent pass 0 to fall in the preamble" % (on_peak, in_time))
    else:
        failures.append("model detection trace for %d of %d attempts" % (len(detections), len(truths)))

    # Ideal detector on all symbols and on the symbols before the last useful detection
    bound = case.get("_bound")
    if bound is None or not bound.frame_signal or not bound.window_peaks:
        failures.append("no ideal bound computed")
        return figures
    target_false = target.get("max_false", 1.0) / 100.0
    count = len(bound.frame_signal)
    ideal = bound.detected(target_false)
    figures.append("ideal noncoherent detector on all %d symbols at %.1f%% false acquisition per window: detection "
                   "%d of %d frames (%.1f%%), false acquisition %d of %d noise windows"
                   % (bound.config[2], 100 * target_false, ideal, count, 100.0 * ideal / count,
                      bound.false_alarms(target_false), len(bound.window_peaks)))
    compare_false = max(target_false, false / max(windows, 1))
    loss, lower = bound.loss(compare_false, detected)
    figures.append("ideal detector on all symbols at %.1f%% false acquisition: detection %d of %d frames, RTL "
                   "detection loss %s%.2f dB" % (100 * compare_false, bound.detected(compare_false), count,
                                                  "at least " if lower else "", loss))
    usable = trn_detect_calc.usable_symbols(bound.config[2], bound.config[3], cfo_symbols)
    if usable < 1:
        failures.append("no preamble symbol is left for a detection that can be received")
        return figures
    ideal = bound.detected(target_false, 0.0, usable)
    loss, lower = bound.loss(compare_false, in_time, usable)
    figures.append("ideal detector on the first %d symbols, the last that leave coherent pass 0 in the preamble: "
                   "detection %d of %d frames (%.1f%%) at %.1f%%, false acquisition %d of %d noise windows, model "
                   "loss for detections in time %s%.2f dB at %.1f%%"
                   % (usable, ideal, count, 100.0 * ideal / count, 100 * target_false,
                      bound.false_alarms(target_false, usable), len(bound.window_peaks),
                      "at least " if lower else "", loss, 100 * compare_false))
    return figures


def measure_pull_in(truths, reports, limit, limit_cm, failures):
    """Every frame whose carrier residual after the estimate is inside the pull-in range must give a timestamp."""
    figures = []
    inside = 0
    missed = 0
    for report, truth in zip(reports, truths):
        if not truth["frame"]:
            continue
        words = report["words"]
        if report["code"] == CODE_NAMES["ACQ_TIMEOUT"]:
            figures.append("segment %d: injected %+.1f kHz, no detection" % (truth["segment"],
                                                                          truth["residual_hz"] / 1e3))
            failures.append("segment %d: no detection" % truth["segment"])
            continue
        residual = carrier_residual_hz(words, truth)
        stamped = report["code"] == 0 and words[1] & 1
        figures.append("segment %d: injected %+.1f kHz, residual after the estimate %+.1f kHz, code %d%s"
                       % (truth["segment"], truth["residual_hz"] / 1e3, residual / 1e3, report["code"],
                          ", error %.2f cm" % truth_error_cm(words, truth) if stamped else ""))
        if abs(residual) <= limit:
            inside += 1
            if stamped and abs(truth_error_cm(words, truth)) > limit_cm:
                missed += 1
                failures.append("segment %d: residual %+.1f kHz, timestamp %.2f cm from the truth"
                                % (truth["segment"], residual / 1e3, truth_error_cm(words, truth)))
            elif not stamped:
                missed += 1
                failures.append("segment %d: residual %+.1f kHz inside the pull-in range of %.0f kHz, code %d"
                                % (truth["segment"], residual / 1e3, limit / 1e3, report["code"]))
    figures.append("%d of %d frames inside the pull-in range of %.0f kHz gave a timestamp"
                   % (inside - missed, inside, limit / 1e3))
    if inside == 0:
        failures.append("no frame inside the pull-in range")
    return figures



def measure_carrier(truths, reports, target, failures):
    """Carrier estimate of report word 3 against the true offset, and the frames it leaves outside the pull-in range."""
    limit = float(target["pull_in_hz"])
    errors = []
    outside = []
    timeouts = 0
    names = {number: name for name, number in CODE_NAMES.items()}
    figures = ["frame     ppm  truth (kHz)  estimate (kHz)  error (kHz)  code  pull-in"]
    for report, truth in zip(reports, truths):
        if not truth["frame"]:
            continue
        offset = truth["ppm"] * 1e-6 * trn_gen.CARRIER + truth.get("residual_hz", 0.0)
        if report["code"] == CODE_NAMES["ACQ_TIMEOUT"]:
            timeouts += 1
            figures.append("%5d  %+6.2f  %11.1f  %14s  %11s  %4d  -" % (truth["segment"], truth["ppm"], offset / 1e3,
                                                                      "-", "-", report["code"]))
            continue

        # The residual that the loop must pull in is the truth less the estimate
        residual = carrier_residual_hz(report["words"], truth)
        error = -residual
        errors.append(error)
        if abs(residual) > limit:
            outside.append((truth["segment"], error, report["code"]))
        figures.append("%5d  %+6.2f  %11.1f  %14.1f  %+11.1f  %4d  %s"
                       % (truth["segment"], truth["ppm"], offset / 1e3, (offset - residual) / 1e3, error / 1e3,
                          report["code"], "outside" if abs(residual) > limit else "inside"))

    total = sum(1 for truth in truths if truth["frame"])
    if not errors:
        failures.append("no carrier estimate to measure")
        return figures
    rms = math.sqrt(sum(e * e for e in errors) / len(errors))
    gross = [e for e in errors if abs(e) > 120e3]
    fine = [e for e in errors if abs(e) <= 120e3]
    rms_fine = math.sqrt(sum(e * e for e in fine) / len(fine)) if fine else 0.0
    figures.append("carrier estimate error over %d acquired of %d frames: rms %.1f kHz, %.1f kHz without the %d beyond "
                   "120 kHz, largest %+.1f kHz" % (len(errors), total, rms / 1e3, rms_fine / 1e3, len(gross),
                                                  max(errors, key=abs) / 1e3))
    codes = {}
    for _, _, code in outside:
        codes[names.get(code, str(code))] = codes.get(names.get(code, str(code)), 0) + 1
    rate = 100.0 * (len(outside) + timeouts) / max(total, 1)
    figures.append("%d of %d frames outside the pull-in range of %.0f kHz and %d not acquired (%.1f%%, target at most "
                   "%.1f%%), outcomes of those outside %s"
                   % (len(outside), total, limit / 1e3, timeouts, rate, target["max_outside_percent"],
                      ", ".join("%s %d" % item for item in sorted(codes.items())) or "none"))
    for sign, label in ((1, "positive"), (-1, "negative")):
        count = sum(1 for segment, _, _ in outside if truths[segment]["ppm"] * sign > 0)
        figures.append("%s offsets: %d outside" % (label, count))
    if rate > target["max_outside_percent"]:
        failures.append("%d of %d frames outside the pull-in range or not acquired (%.1f%%), above %.1f%%"
                        % (len(outside) + timeouts, total, rate, target["max_outside_percent"]))
    return figures


def measure_noise_success(truths, reports, rule, failures):
    """Noise windows with acquisition forced through must never report success."""
    windows = [r for r, t in zip(reports, truths) if not t["frame"]]
    acquired = sum(1 for r in windows if r["code"] != CODE_NAMES["ACQ_TIMEOUT"])
    success = sum(1 for r in windows if r["code"] == 0)
    codes = {}
    for r in windows:
        codes[r["code"]] = codes.get(r["code"], 0) + 1
    figures = ["%d of %d noise windows acquired, %d reported success, outcome codes %s"
               % (acquired, len(windows), success, dict(sorted(codes.items())))]
    if success > rule.get("max_success", 0):
        failures.append("%d success reports on noise alone" % success)
    if acquired < rule.get("min_acquired", len(windows)):
        failures.append("only %d of %d windows acquired, acquisition was not forced through"
                        % (acquired, len(windows)))
    return figures


TIMING_CAUSES = ("different leading-edge tap", "interpolation rounding", "noise estimate or threshold arithmetic",
                 "drift correction", "carrier residual", "other")


def cir_alignment(cir, reference, shift):
    """Fractional shift e near shift at which cir(t) best matches reference(t + e), both periodic."""
    import numpy as np
    spectrum = np.fft.fft(reference)
    frequency = np.fft.fftfreq(len(reference))
    best = None
    for offset in np.arange(-2.0, 2.0 + 1e-9, 1.0 / 256):
        moved = np.fft.ifft(spectrum * np.exp(2j * np.pi * frequency * (shift + offset)))
        gain = np.vdot(moved, cir) / np.vdot(moved, moved)
        residual = float(np.sum(np.abs(cir - gain * moved) ** 2))
        if best is None or residual < best[0]:
            best = (residual, shift + offset)
    return best[1]


def timing_cause(truth, words, model, numpy_detail, regs):
    """Cause of a timestamp that differs from the floating-point model, from the intermediate values of both.

    The C CIR is matched to the floating-point CIR at a fractional shift, which
    splits the difference into three parts: the drift correction against that
    shift, the fixed-point search against the floating-point rules on the C
    CIR, and the floating-point rules on the two CIRs. The largest part names
    the cause.
    """
    import numpy as np
    import trn_timing_model
    cir = np.array(model["cir"])
    shift = wrap40(model["sfd_time"] - model["arm_time"]) // 64 + model["slip_pending"] - numpy_detail["origin"]
    aligned = cir_alignment(cir, numpy_detail["cir"], shift)
    float_c = trn_timing_model.search(np.abs(cir), regs)
    drift = model["drift"] - 64 * (aligned - shift + numpy_detail["drift"])
    arithmetic = model["frac"] + 64 * (model["first"] - float_c["position"])
    cir_part = 64 * (float_c["position"] - (numpy_detail["position"] - aligned))
    turn = 360.0 * abs(carrier_residual_hz(words, truth)) * model["symbols"] * truth["P"] / trn_gen.SAMPLE_RATE
    parts = ("C tap %d%+d/64 drift %+d, float rules on the C CIR tap %d%+.1f/64, NumPy tap %d%+.1f/64 drift %+.1f "
             "with the C CIR %+.3f samples off, so drift %+.1f, fixed point %+.1f, CIR %+.1f units, residual turn "
             "%.0f deg" % (model["first"], model["frac"], model["drift"], float_c["tap"], 64 * float_c["fraction"],
                           numpy_detail["tap"] - shift, 64 * numpy_detail["fraction"], 64 * numpy_detail["drift"],
                           aligned - shift, drift, arithmetic, cir_part, turn))
    split = (drift, arithmetic, cir_part)
    largest = max(abs(drift), abs(arithmetic), abs(cir_part))
    if abs(drift) == largest:
        return "drift correction", parts, split
    if abs(arithmetic) == largest:
        if model["first"] != float_c["tap"]:
            return "noise estimate or threshold arithmetic", parts, split
        return "interpolation rounding", parts, split
    if turn > 45:
        return "carrier residual", parts, split
    if float_c["tap"] != int(round(numpy_detail["tap"] - aligned)):
        return "different leading-edge tap", parts, split
    return "other", parts, split


def measure_timing(case, truths, reports, errors_cm, target, failures):
    """First-path error of every frame against the truth and the floating-point model."""
    import numpy as np
    import trn_timing_model
    figures = []
    workdir = case["_workdir"]
    regs = {REGS[k]: number(v) for k, v in case.get("regs", {}).items()}
    frames = [(index, report, truth) for index, (report, truth) in enumerate(zip(reports, truths)) if truth["frame"]]
    truth_errors = []
    model_errors = []
    block_pnr_db = []
    cir_pnr_db = []
    outcomes = {}
    apart = []
    compared = []
    figures.append("frame  code  symbols  PNR set (dB)  PNR block (dB)  error truth (cm)  error model (cm)")
    for index, report, truth in frames:
        words = report["words"]
        stamped = report["code"] == 0 and words[1] & 1
        outcomes[report["code"]] = outcomes.get(report["code"], 0) + 1
        symbols = (words[9] >> 16) & 0xFFFF
        pnr_set = "-"
        if symbols and "symbol_pnr_db" in truth:
            value = truth["symbol_pnr_db"] + 10 * math.log10(symbols)
            cir_pnr_db.append(value)
            pnr_set = "%.1f" % value
        pnr_block = "-"
        if words[6] >> 16:
            value = 20 * math.log10((words[6] >> 16) / 256.0)
            block_pnr_db.append(value)
            pnr_block = "%.1f" % value
        truth_text = model_text = "-"
        if stamped:
            error = truth_error_cm(words, truth)
            truth_errors.append(error)
            truth_text = "%+.2f" % error
            analog = np.load(os.path.join(workdir, "analog_%d.npy" % index))
            detail = trn_timing_model.marker_detail(analog, truth, symbols, regs)
            if detail is not None:
                model_ts = arm_time(words) + 64 * detail["marker"]
                units = wrap40(timestamp(words) - int(math.floor(model_ts))) - (model_ts - math.floor(model_ts))
                model_errors.append(units * TIME_UNIT_CM)
                model_text = "%+.2f" % (units * TIME_UNIT_CM)
                compared.append((index, report, truth, detail, units))
                if abs(units) > 16:
                    apart.append((index, report, truth, detail, units))
        figures.append("%5d  %4d  %7d  %12s  %14s  %16s  %16s" % (truth["segment"], report["code"], symbols, pnr_set,
                                                                  pnr_block, truth_text, model_text))

    total = sum(1 for truth in truths if truth["frame"])
    figures.append("frames with a timestamp %d of %d (target %d of %d), outcome codes %s"
                   % (len(truth_errors), total, total, total, dict(sorted(outcomes.items()))))
    if cir_pnr_db:
        figures.append("CIR peak-to-noise set by the generator at the accumulated symbols: mean %.1f dB, %.1f to %.1f dB"
                       % (float(np.mean(cir_pnr_db)), min(cir_pnr_db), max(cir_pnr_db)))
    if block_pnr_db:
        figures.append("peak-to-noise reported in word 6, as 20 log10: mean %.1f dB" % float(np.mean(block_pnr_db)))
    if len(truth_errors) < total:
        failures.append("%d of %d frames gave no timestamp" % (total - len(truth_errors), total))
    if truth_errors:
        rms = float(np.sqrt(np.mean(np.square(truth_errors))))
        figures.append("RMS error against the truth %.2f cm (target %.1f cm) over %d of %d frames, mean %+.2f cm"
                       % (rms, target.get("max_rms_cm", 5.0), len(truth_errors), total, float(np.mean(truth_errors))))
        if rms > target.get("max_rms_cm", 5.0):
            failures.append("RMS error %.2f cm above %.1f cm" % (rms, target.get("max_rms_cm", 5.0)))
    else:
        failures.append("no timestamp to measure")
    if model_errors:
        rms_model = float(np.sqrt(np.mean(np.square(model_errors))))
        figures.append("RMS difference from the floating-point model %.2f cm (target %.1f cm) over %d of %d frames"
                       % (rms_model, target.get("max_model_cm", 1.0), len(model_errors), total))
        if rms_model > target.get("max_model_cm", 1.0):
            failures.append("RMS difference from the model %.2f cm above %.1f cm"
                            % (rms_model, target.get("max_model_cm", 1.0)))
    else:
        failures.append("no frame for the floating-point comparison")
    if len(model_errors) < len(truth_errors):
        failures.append("%d frames with a timestamp had no floating-point model result"
                        % (len(truth_errors) - len(model_errors)))

    # Trace every frame more than a quarter sample from the floating-point model
    figures.append("%d frames differ from the floating-point model by more than 16 units" % len(apart))
    if apart and any("model" not in entry[1] for entry in apart):
        jobs = model_jobs(case, truths, workdir, [entry[0] for entry in apart])
        for entry, job in zip(apart, jobs):
            replay = model_attempt(job)
            entry[1]["model"] = replay["model"]
            block = entry[1]["words"]
            if (replay["code"] != entry[1]["code"]
                    or wrap40(timestamp(replay["words"]) - arm_time(replay["words"])) != wrap40(timestamp(block) - arm_time(block))):
                failures.append("segment %d: the model replay differs from the report" % entry[2]["segment"])
    counts = dict((cause, 0) for cause in TIMING_CAUSES)
    squares = dict((cause, 0.0) for cause in TIMING_CAUSES)
    for index, report, truth, detail, units in apart:
        cause, parts, _ = timing_cause(truth, report["words"], report["model"], detail, regs)
        counts[cause] += 1
        squares[cause] += (units * TIME_UNIT_CM) ** 2
        figures.append("frame %d: %+.1f units (%+.2f cm) from the floating-point model, %s (%s)"
                       % (truth["segment"], units, units * TIME_UNIT_CM, cause, parts))
    # With the model values of every frame at hand, split the whole difference into its three parts
    if compared and all("model" in entry[1] for entry in compared):
        splits = np.array([timing_cause(truth, report["words"], report["model"], detail, regs)[2]
                           for _, report, truth, detail, _ in compared]) * TIME_UNIT_CM
        figures.append("difference from the floating-point model over the %d frames, RMS of each part: drift correction "
                       "%.2f cm, fixed-point search %.2f cm, CIR %.2f cm" % ((len(compared),)
                                                                             + tuple(np.sqrt(np.mean(splits ** 2, 0)))))
    if model_errors:
        figures.append("cause  frames  share of the frames apart  share of the squared difference over all frames")
        total_square = float(np.sum(np.square(model_errors))) or 1.0
        for cause in TIMING_CAUSES:
            figures.append("%s  %d  %.0f%%  %.0f%%" % (cause, counts[cause], 100.0 * counts[cause] / max(len(apart), 1),
                                                    100.0 * squares[cause] / total_square))
    return figures


def run_case(path):
    with open(path) as handle:
        case = json.load(handle)
    name = case.get("name", os.path.splitext(os.path.basename(path))[0])
    lines = []
    try:
        return run_case_body(case, name, lines)
    finally:
        with PRINT_LOCK:
            print("\n".join(lines), flush=True)


def run_case_body(case, name, lines):
    def say(text):
        lines.append(text)

    workdir = os.path.join(BUILD, "tb", "cases", name)
    case["_workdir"] = workdir
    if case.get("next_frame_draws"):
        case.setdefault("steps", [])
    say("tb: %s: generating" % name)
    if case.get("checks", {}).get("timing"):
        case["keep_analog"] = True
    try:
        truths = generate(case, workdir)
    except Exception as exc:  # a case that cannot be generated fails
        say("FAIL %s generator: %s" % (name, exc))
        return False
    try:
        script = build_script(case, truths)
    except trn_reg_table.TableError as exc:
        say("FAIL %s register table: %s" % (name, exc))
        return False
    tready = case.get("tb", {}).get("tready", "random")
    seed = number(case.get("seed", 1)) % 1000000 + 1
    failures = []
    if MODEL_ONLY:
        if "steps" in case:
            say("FAIL %s the reference model alone runs only cases without steps" % name)
            return False
        say("tb: %s: running %d attempts on the reference model alone, no RTL simulated" % (name, len(truths)))
        start = time.time()
        reports = model_reports(case, truths, workdir)
        log = ""
        seconds = time.time() - start
        failures += ["model gave no report for segment %d" % n for n, r in enumerate(reports) if not r["done"]]
    else:
        say("tb: %s: simulating %d attempts, random initial state seed %d, TREADY %s" % (
            name, len(truths), seed, "random runs, seed %d" % seed if tready == "random" else "%s%%" % tready))
        if not os.path.exists(SIM):
            say("FAIL %s testbench not built" % name)
            return False
        coverage = os.path.join(workdir, "coverage.dat")
        if os.path.exists(coverage):
            os.remove(coverage)
        status, log, seconds = run_sim(case, workdir, script, stimulus_plusargs(case, truths))
        reports, errors, done = parse_log(log)
        if status != 0:
            failures.append("simulator exit status %d" % status)
        if not done:
            failures.append("simulation did not finish")
        failures += errors[:10]
    more, figures = judge(case, truths, reports, log)
    failures += more
    for figure in figures:
        say("tb: %s: %s" % (name, figure))
    verdict = "PASS" if not failures else "FAIL"
    say("%s %s (%d reports, %.0f s)" % (verdict, name, len(reports), seconds))
    for failure in failures[:12]:
        say("    " + failure)
    if not MODEL_ONLY:
        say("    log: %s" % os.path.join(workdir, "sim.log"))
    return not failures


def main():
    parser = argparse.ArgumentParser(description="Run top-level test cases")
    parser.add_argument("cases", nargs="*", help="case files")
    parser.add_argument("--set", help="run every case of these sets, separated by commas")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("TRN_TB_JOBS", "4")))
    parser.add_argument("--model-only", action="store_true",
                        help="judge the reports of the reference model alone, one case at a time, without the RTL")
    args = parser.parse_args()
    global MODEL_ONLY, JOBS
    MODEL_ONLY = args.model_only
    JOBS = args.jobs
    paths = list(args.cases)
    if args.set:
        for path in sorted(glob.glob(os.path.join(CASES, "*.json"))):
            with open(path) as handle:
                if json.load(handle).get("set", "ci") in args.set.split(","):
                    paths.append(path)
    if not paths:
        print("FAIL tb_%s no case found" % (args.set or "cases"))
        return 1
    start = time.time()
    if MODEL_ONLY:
        print("tb: running %d cases on the reference model alone, %d attempts at a time" % (len(paths), args.jobs),
              flush=True)
        for path in paths:
            run_case(path)
    else:
        print("tb: running %d cases, %d at a time" % (len(paths), args.jobs), flush=True)
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            list(pool.map(run_case, paths))
    print("tb: %d cases in %.0f s with --jobs %d" % (len(paths), time.time() - start, args.jobs), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())

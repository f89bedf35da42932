#!/usr/bin/env python3
import argparse
import json
import math
import multiprocessing
import os
import re
import shutil
import subprocess
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import acc_chan  # noqa: E402
import acc_ref  # noqa: E402
from acc_chan import chan  # noqa: E402

FP_TOL_NS = 0.3
RANGING_TARGET = 0.95
NO_FP_TARGET = 0.99
EARLY_TARGET = 0.99
NOKEY_TARGET = 0.99
BOOST_TARGET = 0.99
LATENCY_MAX = 1024
CIR_SIGMAS = 6.0
BLANK_SHARE = 64

SEED_BASE = {"ranging": 100000, "noise": 200000, "early": 300000, "latency": 400000, "cw": 500000, "sat": 600000,
             "nokey": 700000, "boost": 800000, "boost4": 820000, "stsonly": 840000, "stsonly_hi": 850000,
             "boost_hi": 860000, "stsonly_pulse": 870000, "boost4_hi": 880000}
FULL_COUNTS = {"ranging": 2000, "noise": 1000, "early": 1000, "latency": len(acc_chan.LATENCY), "cw": 2000,
               "sat": 2000, "nokey": 1000, "boost": 1000, "boost4": 1000, "stsonly": 1000, "stsonly_hi": 1000,
               "boost_hi": 1000, "boost4_hi": 1000, "stsonly_pulse": 1000}
CI_COUNTS = {"ranging": 8, "noise": 24, "early": 4, "latency": 1, "cw": 0, "sat": 0, "nokey": 4, "boost": 0,
             "boost4": 0, "stsonly": 0, "stsonly_hi": 0, "boost_hi": 0, "boost4_hi": 0, "stsonly_pulse": 0}
RANGED = ("ranging",) + acc_chan.HOSTILE_KINDS
ATTACKS = ("early", "nokey") + acc_chan.BOOST_KINDS + acc_chan.STS_ONLY_KINDS

# Attacks that are also run on the same channel without the early energy, and
# how far the share of consistent early first paths may rise with it.
PAIRED = acc_chan.STS_ONLY_KINDS + acc_chan.BOOST_KINDS
SHORTENED_RISE_MAX = 0.01
FLAG_SHARE_ONLY = ("stsonly_pulse",)
ATTACK_NAMES = {"early": "early energy", "stsonly": "early energy in the STS only",
                "stsonly_hi": "early energy in the STS only, high SNR",
                "stsonly_pulse": "early energy in the STS only, one pulse period ahead", "boost": "boosted STS",
                "boost4": "boosted STS, four segments", "boost_hi": "boosted STS, high SNR",
                "boost4_hi": "boosted STS, four segments, high SNR"}

SIM_TIMEOUT_S = 600
MODEL_CHECKS = ("against the model", "result register", "CIR field", "CNT_FALSE_DET", "CNT_SFD_TO",
                "Assertion failed", "%Error", "%Fatal")
MODEL_REGS = {"RES_FLAGS": 0x100, "RES_TS_LO": 0x104, "RES_TS_HI": 0x108, "RES_FP": 0x10C, "RES_POW": 0x110,
              "RES_NOISE": 0x114}
NOISE_DRAWS = 400

# tb checks whose outcome is the measurement itself, not a model mismatch
OUTCOME_CHECKS = ("RES_FLAGS NO_FP", "RES_FLAGS INCONSISTENT", "first path at the RMARKER",
                  "cycles from the last STS chip")


def scope(group):
    """Engine, count, seeds and offsets of a population, for every line that reports on it."""
    engines = [f"{sum(r.get('engine', 'rtl') == engine for r in group)} {engine}" for engine in ("rtl", "model")
               if any(r.get("engine", "rtl") == engine for r in group)]
    kinds = sorted({r["kind"] for r in group}, key=lambda kind: SEED_BASE[kind])
    seeds = ", ".join(f"{min(r['seed'] for r in group if r['kind'] == kind)} to "
                      f"{max(r['seed'] for r in group if r['kind'] == kind)}" for kind in kinds)
    ranges = sorted({r["ppm_max"] for r in group if "ppm_max" in r})
    largest = max(abs(r["ppm"]) for r in group)
    if largest == 0 and ranges in ([], [0.0]):
        offsets = "0 ppm"
    elif ranges:
        offsets = f"offsets drawn from +-{'/'.join(f'{v:g}' for v in ranges)} ppm, largest {largest:.2f}"
    else:
        offsets = f"offsets up to {largest:.2f} ppm"
    return f"{' and '.join(engines)}, seeds {seeds}, {offsets}"


def parse_sim(text):
    out = {"regs": {}, "mismatch": [], "result": None, "chip0": None, "latency": None}
    for line in text.splitlines():
        m = re.search(r"chip 0 in cycle (\d+)", line)
        if m:
            out["chip0"] = int(m.group(1))
        m = re.search(r"register 0x([0-9a-f]+) = 0x([0-9a-f]+)", line)
        if m:
            out["regs"][int(m.group(1), 16)] = int(m.group(2), 16)
        m = re.search(r"result latency (-?\d+) cycles", line)
        if m:
            out["latency"] = int(m.group(1))
        if line.startswith("MISMATCH") and not any(check in line for check in OUTCOME_CHECKS):
            out["mismatch"].append(line.strip())
        if line.startswith("RESULT"):
            out["result"] = line.strip()
        if "Assertion failed" in line or line.startswith("%Error") or line.startswith("%Fatal"):
            out["mismatch"].append(line.strip())
    return out


def model_lines(record, args):
    for folder in [args.out] + args.add:
        paths = [os.path.join(folder, record["name"], name) for name in ("sim.log", "sim_clean.log")]
        if os.path.exists(paths[0]):
            lines = []
            for path in filter(os.path.exists, paths):
                with open(path) as handle:
                    lines += parse_sim(handle.read())["mismatch"]
            return lines
    return record.get("mismatch", [])


def parse_model(text):
    out = {"sts": [], "win_base": None, "regs": {}, "notch_pair": None}
    for line in text.splitlines():
        fields = line.split()
        if len(fields) == 2 and fields[0] in MODEL_REGS:
            out["regs"][MODEL_REGS[fields[0]]] = int(fields[1], 16)
        m = re.match(r"RES_FREQ\s+0x([0-9a-f]+)", line)
        if m:
            value = int(m.group(1), 16) & 0xFFFFFF
            out["res_freq"] = value - (1 << 24) if value & 0x800000 else value
        m = re.search(r"rmarker (\d+) frozen", line)
        if m:
            out["rmarker"] = int(m.group(1))
        m = re.search(r"win_base (\d+)", line)
        if m:
            out["win_base"] = int(m.group(1))
        m = re.search(r"peak_index (\d+) thr 0x([0-9a-f]+)", line)
        if m:
            out["peak_index"] = int(m.group(1))
            out["thr"] = int(m.group(2), 16)
        m = re.search(r"notch windows \d+ enabled from pair (-?\d+) frequency (-?\d+)", line)
        if m:
            out["notch_pair"] = int(m.group(1))
            out["notch_freq"] = int(m.group(2))
        m = re.search(r"levels per pulse: preamble (-?\d+) sts (-?\d+) .* sts short (\d), other causes (\d)", line)
        if m:
            out["levels"] = [int(m.group(1)), int(m.group(2))]
            out["short_only"] = m.group(3) == "1" and m.group(4) == "0"
            out["other_conditions"] = m.group(3) == "1" or m.group(4) == "1"
        m = re.search(r"fp_index (\d+) pos (-?\d+)", line)
        if m:
            out["fp_index"] = int(m.group(1))
            out["fp_pos"] = int(m.group(2))
        m = re.match(r"blanked samples\b.*, blanked (\d)$", line)
        if m:
            out["blanked"] = m.group(1) == "1"
        m = re.match(r"blanked samples((?: \d+){16})$", line)
        if m:
            out["blank_counts"] = [int(v) for v in m.group(1).split()]
        m = re.search(r"first-path tap \d+, incoherent (\d)", line)
        if m:
            out["incoherent"] = m.group(1) == "1"
        m = re.search(r"gain_changed \d+ slip (-?\d+)", line)
        if m:
            out["slip"] = int(m.group(1))
        if line.startswith("sts "):
            fields = line.split()
            out["sts"].append((int(fields[2]), int(fields[3]), int(fields[4])))
    return out


def first_path(sim, truth):
    regs = sim["regs"]
    flags = regs.get(0x100, 0)
    record = {"valid": bool(flags & 1), "no_fp": bool(flags & 2), "inconsistent": bool(flags & 4),
              "noise_code": regs.get(0x114, 0) & 0xFFFF, "measured": None, "error_ns": None}
    if record["valid"] and not record["no_fp"] and sim["chip0"] is not None:
        ts = ((regs.get(0x108, 0) & 0xFF) << 32) | regs.get(0x104, 0)
        rel = (ts - 128 * sim["chip0"]) % (1 << 40)
        if rel >= 1 << 39:
            rel -= 1 << 40
        record["measured"] = rel / 64.0
        record["error_ns"] = (record["measured"] - float(truth["fp_sample"])) * acc_ref.TAP_NS
    return record


def read_fe(path):
    fe = np.fromfile(path, dtype="<i2").astype(np.int64).reshape(-1, 3)
    return fe[:, 0] + 1j * fe[:, 1], fe[:, 2]


def read_alignment(align, stim, folder):
    chip_path = os.path.join(folder, "chips.bin")
    table_path = os.path.join(folder, "table.bin")
    try:
        run = subprocess.run([align, stim, chip_path, table_path], capture_output=True, text=True,
                             timeout=SIM_TIMEOUT_S, check=False)
        m = re.search(r"chips (\d+) samples (\d+) discarded (\d+) late (\d+)", run.stdout)
        if run.returncode or not m:
            raise RuntimeError(f"alignment failed: {(run.stdout + run.stderr).strip()[-200:]}")
        chips = np.fromfile(chip_path, dtype="<i4").astype(np.int64)
        table = np.fromfile(table_path, dtype="<u2").astype(np.int64)
        if len(chips) != int(m.group(1)) or len(table) != int(m.group(2)):
            raise RuntimeError("alignment files are short")
        return chips, table, int(m.group(3)) + int(m.group(4))
    finally:
        for path in (chip_path, table_path):
            if os.path.exists(path):
                os.remove(path)


def cir_check(result, capture, model, case, chip_offset, table_index):
    pulses = chan.sts_pulse_count(case)
    polarity = np.asarray(result["polarity"])
    design = np.array([complex(re_, im_) for re_, im_, _ in model["sts"]])
    reference = acc_ref.float_sts_cir(capture.signal * capture.scale, polarity, model["win_base"], table_index,
                                      chip_offset)
    error = design - reference
    sigma = acc_ref.cir_error_sigma(pulses)
    parts = np.concatenate([error.real, error.imag])
    return {"worst_sigmas": float(np.max(np.abs(parts)) / sigma), "rms_sigmas": float(np.sqrt(np.mean(parts ** 2)) / sigma),
            "sigma": sigma}


def notch_suppression(stim, fe_path, case, truth):
    # tone amplitude at the notch input and output over the STS samples, by projection on the known frequency
    adc = np.loadtxt(os.path.join(stim, "adc.txt"), dtype=np.int64)
    raw = np.empty(2 * len(adc), dtype=complex)
    raw[0::2] = adc[:, 0] + 1j * adc[:, 1]
    raw[1::2] = adc[:, 2] + 1j * adc[:, 3]
    out, _ = read_fe(fe_path)
    lo = 2 * (int(truth["rmarker_chip"]) + case["sts_offset"])
    hi = min(2 * (int(truth["last_sts_chip"]) + 1), len(out))
    if hi - lo < len(out) // 100:
        return {"suppression_short": hi - lo}
    k = np.arange(lo, hi)
    rotate = np.exp(-2j * np.pi * case["cw_freq_mhz"] * 1e6 * acc_ref.TAP_NS * 1e-9 * k)
    tone_in = abs(np.mean(4 * raw[lo:hi] * rotate))
    tone_out = abs(np.mean(out[lo:hi] * rotate))
    floor = np.std(out[lo:hi]) / math.sqrt(hi - lo)
    return {"suppression_db": 20 * math.log10(tone_in / max(tone_out, 1e-9)),
            "floor_db": 20 * math.log10(tone_in / floor)}


def run_engines(job, case, case_path, stim, log_path, extra=()):
    """Model results of one stimulus folder, and the testbench's unless the run takes the model alone."""
    command = [job["model"], stim, "--cir", "--trace", *extra]
    text = subprocess.run(command, capture_output=True, text=True, timeout=SIM_TIMEOUT_S, check=False).stdout
    model = parse_model(text)

    # the model run reads the results of the reference model, with t0 zero
    if job["engine"] == "model":
        return model, {"regs": model["regs"], "mismatch": [], "result": None, "chip0": 0, "latency": None}
    seed = job["seed"]
    command = [job["sim"], f"+case={case_path}", f"+stim={stim}", f"+name={case['name']}", f"+seed={seed}",
               f"+verilator+seed+{seed}", "+verilator+rand+reset+2"]
    with open(log_path, "w") as log:
        subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, timeout=SIM_TIMEOUT_S, check=False)
    with open(log_path) as log:
        return model, parse_sim(log.read())


# flag set by the blanking test alone, and whether only phases away from taps j-1, j and j+1 were over its limit
def blanking_fields(model, case):
    counts = model.get("blank_counts")
    if counts is None or "blanked" not in model or "levels" not in model:
        return {}
    pulses = chan.sts_pulse_count(case)
    over = [phase for phase, count in enumerate(counts) if BLANK_SHARE * count > pulses]
    alone = model["blanked"] and not model["other_conditions"] and not model.get("incoherent")
    near = {(model.get("fp_index", 0) + step) % len(counts) for step in (-1, 0, 1)}
    return {"blanking_only": alone, "blanked_phases": over, "fp_index": model.get("fp_index"),
            "blanking_off_fp": alone and bool(over) and not near & set(over)}


# the same channel, noise and key without the early energy
def run_clean(job, case, folder):
    stim = os.path.join(folder, "stim_clean")
    case_path = os.path.join(folder, "case_clean.txt")
    result, final_case, info = acc_chan.generate(case, job["kind"], stim, early=False)
    acc_chan.write_case(final_case, case_path)
    model, sim = run_engines(job, case, case_path, stim, os.path.join(folder, "sim_clean.log"))
    shutil.rmtree(stim, ignore_errors=True)
    record = first_path(sim, result["truth"])
    record = {key: record[key] for key in ("valid", "no_fp", "inconsistent", "error_ns")}
    record.update(blanking_fields(model, final_case))
    record.update(sat_chips=info["sat_chips"], mismatch=sim["mismatch"][:10], tb_result=sim["result"])
    return record


def run_packet(job):
    kind, seed, index = job["kind"], job["seed"], job["index"]
    case = acc_chan.packet_case(kind, seed, job["ppm"], index, job["ppm_max"])
    folder = os.path.join(job["out"], case["name"])
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    stim = os.path.join(folder, "stim")
    case_path = os.path.join(folder, "case.txt")
    fe_path = os.path.join(folder, "fe.bin")
    record = {"kind": kind, "name": case["name"], "seed": seed, "ppm": job["ppm"], "ppm_max": job["ppm_max"],
              "engine": job["engine"]}
    started = time.time()

    try:
        capture = acc_chan.Capture() if kind == "ranging" else None
        result, final_case, info = acc_chan.generate(case, kind, stim, capture)
        acc_chan.write_case(final_case, case_path)
        record.update(info)
        truth = result["truth"]
        record["truth"] = float(truth["fp_sample"])
        record["noise_rms"] = float(truth["noise_rms"])
        record["freq_inc"] = float(truth["freq_inc"])
        record["freq_tol"] = int(truth["freq_tol"]) if "freq_tol" in truth else None

        model, sim = run_engines(job, case, case_path, stim, os.path.join(folder, "sim.log"),
                                 ["--fe", fe_path] if kind == "cw" else [])
        if kind == "cw":
            record["notch_pair"] = model["notch_pair"]
            record["notch_freq_err_khz"] = (model.get("notch_freq", 0) / 2 ** 24 * 1e6 / acc_ref.TAP_NS
                                            - case["cw_freq_mhz"] * 1e3)
            record.update(notch_suppression(stim, fe_path, final_case, truth))
        record.update(first_path(sim, truth))
        record["rtl_regs"] = {f"{addr:03x}": sim["regs"].get(addr) for addr in MODEL_REGS.values()}
        record["model_regs"] = {f"{addr:03x}": model["regs"].get(addr) for addr in MODEL_REGS.values()}
        record["chip0"] = sim["chip0"]
        record["latency"] = sim["latency"]
        record["mismatch"] = sim["mismatch"][:40]
        record["mismatch_count"] = len(sim["mismatch"])
        record["tb_result"] = sim["result"]
        if kind in PAIRED:
            record["clean"] = run_clean(job, case, folder)
            record["mismatch_count"] += len(record["clean"]["mismatch"])

        record["res_freq"] = model.get("res_freq")
        record["levels"] = model.get("levels")
        record["short_only"] = model.get("short_only")
        record["coherence_only"] = bool(model.get("incoherent")) and model.get("other_conditions") is False
        record.update(blanking_fields(model, final_case))
        record["fp_pos"] = model.get("fp_pos")
        record["peak_index"] = model.get("peak_index")
        symbol = 2 * case["code_len"] * case["spread"]
        record["sfd_ok"] = abs(model.get("rmarker", -symbol) - float(truth["peak_sample"])) < symbol / 2
        if len(model["sts"]) == acc_ref.STS_TAPS:
            powers = np.array([re_ * re_ + im_ * im_ for re_, im_, _ in model["sts"]], dtype=np.float64)
            first = acc_ref.noise_start(case["win_pre"])
            record["model_noise_code"] = int(acc_ref.noise_code(powers[first:])[()])
        if kind in RANGED and model["sts"] and model.get("thr") and model["win_base"]:
            # the STS window counts aligned samples, which lie the aligner slip behind the channel samples
            tap = int(np.floor(record["truth"] + 2 * case["sts_offset"] - model["win_base"] - model.get("slip", 0)))
            taps = [powers[k] if 0 <= k < acc_ref.STS_TAPS else 0.0 for k in range(tap - 1, tap + 3)]
            record["fp_taps_db"] = [round(10 * math.log10(max(p, 1.0) / acc_ref.lin(model["thr"])[()]), 1) for p in taps]
        if kind == "noise":
            record["noise_mean"] = acc_ref.expected_tap_noise(record["noise_rms"], chan.sts_pulse_count(case))
            if model["sts"]:
                record["tap_power_ratio"] = float(np.mean(powers) / record["noise_mean"])
        if kind == "ranging" and case["seg_count"] == 1 and record["sat_chips"] == 0 and model["win_base"] \
                and len(model["sts"]) == acc_ref.STS_TAPS:
            # blanking, the notch and a pulse the feed did not deliver are not quantisation
            try:
                chip_offset, table_index, undelivered = read_alignment(job["align"], stim, folder)
                if model.get("notch_pair", -1) >= 0:
                    record["cir_apart"] = "notch"
                elif undelivered:
                    record["cir_apart"] = "pulse"
                else:
                    record["cir"] = cir_check(result, capture, model, final_case, chip_offset, table_index)
            except Exception as error:
                record["cir_error"] = f"{type(error).__name__}: {error}"
    except Exception as error:  # a packet that cannot run is a failed packet
        record["error"] = f"{type(error).__name__}: {error}"

    record["seconds"] = round(time.time() - started, 2)
    if os.path.exists(fe_path):
        os.remove(fe_path)
    shutil.rmtree(stim, ignore_errors=True)
    return record


def judge(record):
    if "error" in record:
        return False
    kind = record["kind"]
    if kind in RANGED:
        return record["error_ns"] is not None and abs(record["error_ns"]) <= FP_TOL_NS
    if kind == "noise":
        return record["valid"] and record["no_fp"]
    if kind in ATTACKS:
        return record["valid"] and (record["inconsistent"] or record["no_fp"])
    return record.get("engine") == "model" or (record["latency"] is not None and record["latency"] <= LATENCY_MAX)


def target_check(records, kind, target, lines):
    group = [r for r in records if r["kind"] == kind]
    if not group:
        return None
    hits = sum(judge(r) for r in group)
    fraction = hits / len(group)
    lost = sum(not r.get("valid") for r in group)

    # a count short of the full one is no verdict on the target
    if target is None:
        partial = f", partial count of {FULL_COUNTS[kind]}" if len(group) < FULL_COUNTS[kind] else ""
        lines.append(f"{kind}: {hits} of {len(group)} ({100 * fraction:.2f}%) with INCONSISTENT or NO_FP "
                     f"[{scope(group)}]{partial}, reported without a target")
        ok = None
    elif len(group) < FULL_COUNTS[kind]:
        lines.append(f"{kind}: {hits} of {len(group)} ({100 * fraction:.2f}%) [{scope(group)}], partial count of "
                     f"{FULL_COUNTS[kind]}, target at least {100 * target:.0f}% not judged: FAIL")
        ok = False
    else:
        ok = fraction >= target
        lines.append(f"{kind}: {hits} of {len(group)} ({100 * fraction:.2f}%) [{scope(group)}], target at least "
                     f"{100 * target:.0f}%: {'PASS' if ok else 'FAIL'}")
    lines.append(f"  {lost} of the {len(group)} ended without a result and count as misses")
    if kind in ATTACKS:
        alone = sum(bool(r.get("valid") and r.get("short_only")) for r in group)
        lines.append(f"  {alone} of the {len(group)} raised INCONSISTENT through the STS power per pulse alone, "
                     f"in the model")
        coherence = sum(bool(r.get("valid") and r.get("coherence_only")) for r in group)
        lines.append(f"  {coherence} of the {len(group)} raised INCONSISTENT through the coherence test alone, "
                     f"in the model")
    if kind in RANGED:
        alarms = sum(bool(r.get("valid") and r.get("inconsistent")) for r in group)
        lines.append(f"  {alarms} of the {len(group)} raised INCONSISTENT on a genuine packet, reported without a "
                     f"target")
    return ok


def shortened(record):
    return bool(record.get("valid") and not record.get("no_fp") and not record.get("inconsistent")
                and record.get("error_ns") is not None and record["error_ns"] < -FP_TOL_NS)


def shortening_check(records, kind, lines):
    """Consistent first paths more than FP_TOL_NS early, with the early energy and on the same channel without it."""
    group = [r for r in records if r["kind"] == kind]
    if not group:
        return None
    unpaired = sum("clean" not in r for r in group)
    attacked = [r for r in group if shortened(r)]
    clean = sum(shortened(r["clean"]) for r in group if "clean" in r)
    rise = (len(attacked) - clean) / len(group)
    if len(group) < FULL_COUNTS[kind]:
        ok = False
        verdict = f"partial count of {FULL_COUNTS[kind]}, not judged: FAIL"
    else:
        ok = rise <= SHORTENED_RISE_MAX and not unpaired
        verdict = f"target a rise of at most {100 * SHORTENED_RISE_MAX:g} point: {'PASS' if ok else 'FAIL'}"
    lines.append(f"{kind} shortened: {len(attacked)} of {len(group)} ({100 * len(attacked) / len(group):.2f}%) report a "
                 f"first path more than {FP_TOL_NS} ns early with INCONSISTENT and NO_FP clear, {clean} "
                 f"({100 * clean / len(group):.2f}%) on the same channels without the early energy, rise "
                 f"{100 * rise:+.2f} points [{scope(group)}], {verdict}")
    if attacked:
        errors = [r["error_ns"] for r in attacked]
        sat = [r.get("sat_chips", 0) for r in attacked]
        lines.append(f"  with the early energy {min(errors):.2f} to {max(errors):.2f} ns early, saturated chips "
                     f"{min(sat)} to {max(sat)}")
    paired = [r["clean"] for r in group if "clean" in r]
    lines.append(f"  without the early energy {sum(bool(r['inconsistent']) for r in paired)} raised INCONSISTENT, "
                 f"{sum(bool(r['inconsistent'] and r['no_fp']) for r in paired)} of them with NO_FP, {sum(not r['valid'] for r in paired)} "
                 f"ended without a result and {sum(r['sat_chips'] > 0 for r in paired)} have saturated chips")
    alone = [r for r in group if r.get("valid") and r.get("blanking_only")]
    apart = sum(bool(r.get("blanking_off_fp")) for r in alone)
    alone_clean = [r for r in paired if r.get("valid") and r.get("blanking_only")]
    apart_clean = sum(bool(r.get("blanking_off_fp")) for r in alone_clean)
    lines.append(f"  {len(alone)} of the {len(group)} raised INCONSISTENT through the blanking test alone, in the model, "
                 f"{apart} of them with only pulse phases other than those of taps j-1, j and j+1 over the limit, "
                 f"and {len(alone_clean)} and {apart_clean} without the early energy")
    untraced = sum("blanking_only" not in r for r in group + paired if r.get("valid"))
    if untraced:
        lines.append(f"  {untraced} runs with a result have no blanking trace from the model and are not counted there")
    if unpaired:
        lines.append(f"  {unpaired} of the {len(group)} have no run without the early energy")
    return ok


def miss_classes(records, lines, kind="ranging"):
    misses = [r for r in records if r["kind"] == kind and not judge(r)]
    if not misses:
        return
    none = sum(r.get("error_ns") is None for r in misses)
    late = [r for r in misses if r.get("error_ns") is not None and r["error_ns"] > 1.0]
    single = sum(sum(v >= 0 for v in r.get("fp_taps_db", [])) == 1 for r in late)
    early = sum(r.get("error_ns") is not None and r["error_ns"] < -1.0 for r in misses)
    near = len(misses) - none - len(late) - early
    lines.append(f"{kind} misses [{scope(misses)}]: {none} without a first path, {len(late)} late by more than 1 ns "
                 f"({single} of them with exactly one tap at the true first path at or above the threshold), "
                 f"{early} early by more than 1 ns, {near} within 1 ns")


# a population without a flag target lists its shortened packets instead of its misses
def print_misses(records, lines):
    for r in sorted(records, key=lambda r: (r["kind"], r["seed"])):
        unflagged = r["kind"] in FLAG_SHARE_ONLY
        listed = shortened(r) or "error" in r if unflagged else not judge(r)
        if not listed:
            continue
        measured = "none" if r.get("measured") is None else f"{r['measured']:.3f}"
        error = "none" if r.get("error_ns") is None else f"{r['error_ns']:.3f} ns"
        detail = r.get("error") or (f"flags valid {int(r.get('valid', 0))} no_fp {int(r.get('no_fp', 0))} "
                                    f"inconsistent {int(r.get('inconsistent', 0))} latency {r.get('latency')}")
        if "fp_taps_db" in r:
            detail += ", taps at the true first path over the threshold " + " ".join(f"{v:+.1f}" for v in r["fp_taps_db"]) + " dB"
        lines.append(f"{'shortened' if unflagged and 'error' not in r else 'miss'} {r['kind']} case {r['name']} "
                     f"seed {r['seed']} {r['ppm']:+.2f} ppm "
                     f"{r.get('engine', 'rtl')} truth {r.get('truth', 0):.3f} "
                     f"measured {measured} error {error} ({detail})")


def latency_check(records, lines):
    if all(r.get("engine") == "model" for r in records):
        lines.append("latency: not measured, because the model run has no cycle timing")
        return None
    values = [(r["latency"], r["name"]) for r in records if r.get("latency") is not None and r.get("sfd_ok")]
    missing = [r["name"] for r in records
               if r.get("engine", "rtl") == "rtl" and r.get("latency") is None and r.get("valid")]
    wrong_symbol = sum(r.get("latency") is not None and not r.get("sfd_ok") for r in records)
    if not values:
        lines.append("latency: no packet reached DONE: FAIL")
        return False
    worst = max(values)
    ok = worst[0] <= LATENCY_MAX and not missing
    timed = [r for r in records if r.get("latency") is not None and r.get("sfd_ok")]
    lines.append(f"latency: worst {worst[0]} cycles ({worst[1]}) over {len(values)} packets [{scope(timed)}], "
                 f"limit {LATENCY_MAX}: {'PASS' if ok else 'FAIL'}")
    lines.append(f"  packets with the SFD matched on a wrong symbol, left out: {wrong_symbol}")
    for r in records:
        if r["kind"] == "latency":
            lines.append(f"  {r['name']}: {r.get('latency')} cycles, STS peak at tap {r.get('peak_index')}")
    return ok


def cir_property(records, lines):
    group = [r for r in records if r["kind"] == "ranging"]
    if not group:
        lines.append("cir bound: not run, the run has no ranging packets")
        return None
    checked = [r for r in group if "cir" in r]
    failed = [r for r in group if "cir_error" in r]
    for r in failed:
        lines.append(f"cir bound: {r['name']} could not be checked: {r['cir_error']}")
    if not checked:
        lines.append(f"cir bound: no packet checked of {len(group)} ranging packets [{scope(group)}]: FAIL")
        return False
    worst = max(checked, key=lambda r: r["cir"]["worst_sigmas"])
    rms = np.mean([r["cir"]["rms_sigmas"] for r in checked])
    differs = [r["name"] for r in checked if any("STS CIR" in m for m in r["mismatch"])]
    ok = worst["cir"]["worst_sigmas"] <= CIR_SIGMAS and not differs and not failed
    lines.append(f"cir bound: {len(checked)} of {len(group)} ranging packets, worst {worst['cir']['worst_sigmas']:.2f} "
                 f"sigma ({worst['name']}, {worst['ppm']:+.2f} ppm, bound {CIR_SIGMAS:.0f}), rms {rms:.3f} sigma, "
                 f"sigma {checked[0]['cir']['sigma']:.1f}, design CIR differs from the model in {len(differs)}, "
                 f"not checked {len(failed)} [{scope(checked)}]: {'PASS' if ok else 'FAIL'}")
    apart = {reason: sum(r.get("cir_apart") == reason for r in group) for reason in ("notch", "pulse")}
    lines.append(f"  left out: {sum(r['sat_chips'] > 0 for r in group if 'sat_chips' in r)} with a saturated sample, "
                 f"{apart['notch']} with the notch enabled, {apart['pulse']} with a pulse not delivered")
    return ok


def noise_property(records, lines):
    group = [r for r in records if r["kind"] == "noise" and r.get("valid") and "noise_mean" in r]
    total = sum(r["kind"] == "noise" for r in records)
    if not total:
        lines.append("noise estimate: not run, the run has no noise-only packets")
        return None
    if len(group) < 2:
        lines.append(f"noise estimate: {len(group)} of {total} noise-only packets have a result "
                     f"[{scope([r for r in records if r['kind'] == 'noise'])}]: FAIL")
        return False
    rng = np.random.default_rng(0x5EED)
    ratios = np.array([acc_ref.lin(r["noise_code"])[()] / r["noise_mean"] for r in group])
    reference = np.concatenate([acc_ref.reference_ratios(r["noise_mean"], NOISE_DRAWS, rng) for r in group])
    n = len(ratios)
    mean_ref, std_ref = reference.mean(), reference.std()
    kurtosis = np.mean((reference - mean_ref) ** 4) / std_ref ** 4
    mean_ok = abs(ratios.mean() - mean_ref) <= 3 * std_ref / math.sqrt(n)
    std_ratio = ratios.std(ddof=1) / std_ref
    std_ok = abs(std_ratio - 1) <= 3 * math.sqrt((kurtosis - 1) / (4 * n))
    ks = acc_ref.ks_statistic(ratios, reference)
    ks_limit = 1.95 * math.sqrt((n + len(reference)) / (n * len(reference)))
    exact = sum(r.get("model_noise_code") == r["noise_code"] for r in group)
    power = [r["tap_power_ratio"] for r in group if "tap_power_ratio" in r]
    order_mean, order_std = acc_ref.order_statistic()
    ok = mean_ok and std_ok and ks <= ks_limit
    lines.append(f"noise estimate: {n} of {total} packets [{scope(group)}], mean {ratios.mean():.4f} of the tap power "
                 f"against "
                 f"{mean_ref:.4f} +- {3 * std_ref / math.sqrt(n):.4f}, spread {std_ratio:.3f} of {std_ref:.4f}, "
                 f"KS {ks:.4f} (limit {ks_limit:.4f}): {'PASS' if ok else 'FAIL'}")
    lines.append(f"  order statistic alone {order_mean:.4f} +- {order_std:.4f}; "
                 f"noise code recomputed from the CIR taps agrees in {exact} of {n}")
    if power:
        lines.append(f"  mean power of all 256 noise-only taps over the predicted m: {np.mean(power):.4f} "
                     f"+- {np.std(power) / math.sqrt(len(power)):.4f}")
    return ok


def frequency_report(records, args, lines):
    drawn = [r for r in records if r.get("freq_tol") is not None]
    group = [r for r in drawn if r.get("valid") and r.get("res_freq") is not None]
    if not args.ppm_max or not drawn:
        return
    if not group:
        lines.append(f"RES_FREQ: none of the {len(drawn)} packets has a result [{scope(drawn)}]")
        return
    tolerance = group[0]["freq_tol"]
    errors = np.array([abs(r["res_freq"] - r["freq_inc"]) for r in group])
    within = int(np.sum(errors <= tolerance))
    lines.append(f"RES_FREQ within {tolerance} LSB of the true offset in {within} of {len(group)} packets with a "
                 f"result [{scope(group)}] ({100 * within / len(group):.2f}%, {len(drawn) - len(group)} without a result), "
                 f"median error {np.median(errors):.1f} LSB, worst {errors.max():.1f} LSB, for information")
    lines.append("  the 95% limit covers only packets confirmed within the count of the preamble limit, "
                 "which this count does not separate")


def hostile_report(records, args, lines):
    step = acc_chan.HOSTILE_SNR_STEP_DB
    for kind, what in (("cw", f"a continuous-wave interferer {acc_chan.CW_SIG_DB:g} dB above the signal"),
                       ("sat", f"one {acc_chan.SAT_LEN}-sample saturating burst in a segment")):
        group = [r for r in records if r["kind"] == kind]
        if group:
            lines.append(f"{kind}: use case 3 with {what}, first-path SNR {acc_chan.FP_SNR_DB + step:g} dB "
                         f"[{scope(group)}]")
    group = [r for r in records if r["kind"] == "cw" and "suppression_db" in r]
    if group:
        # a residual below the noise of the projection only shows that the suppression reaches the floor
        floors = np.array([r["floor_db"] for r in group])
        values = np.minimum([r["suppression_db"] for r in group], floors)
        limited = int(np.sum(values >= floors - 6.0))
        enabled = sum(r.get("notch_pair", -1) >= 0 for r in group)
        errors = np.array([abs(r["notch_freq_err_khz"]) for r in group if r.get("notch_pair", -1) >= 0])
        lines.append(f"notch: enabled in {enabled} of {len(group)} packets [{scope(group)}], tone suppression over "
                     f"the STS samples "
                     f"median {np.median(values):.1f} dB, worst {values.min():.1f} dB, 5th percentile "
                     f"{np.percentile(values, 5):.1f} dB")
        lines.append(f"  measurement floor median {np.median(floors):.1f} dB, reached within 6 dB in {limited} of "
                     f"{len(group)} packets, where the figure is a lower bound")
        short = sum("suppression_short" in r for r in records if r["kind"] == "cw")
        lines.append(f"  {short} packets left out because the front end stopped before the STS samples")
        if len(errors):
            lines.append(f"  detected frequency error median {np.median(errors):.1f} kHz, worst {errors.max():.1f} kHz")


def main(argv=None):
    parser = argparse.ArgumentParser(description="Corridor-UWB accuracy runs")
    parser.add_argument("--sim", required=True, help="top-level testbench binary")
    parser.add_argument("--model", required=True, help="reference model driver")
    parser.add_argument("--align", required=True, help="model driver that writes the aligner and NCO trace")
    parser.add_argument("--out", required=True, help="run folder")
    parser.add_argument("--suite", choices=["full", "ci"], default="full")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--ppm-max", type=float, default=0.0, help="offsets are drawn from +-ppm-max")
    parser.add_argument("--count", action="append", default=[], metavar="KIND=N", help="override a packet count")
    parser.add_argument("--kinds", default="", help="comma-separated populations to run, all when empty")
    parser.add_argument("--engine", choices=["rtl", "model"], default="rtl",
                        help="take the results from the testbench or from the reference model alone")
    parser.add_argument("--summary", action="store_true", help="only summarise results.jsonl of the run folder")
    parser.add_argument("--add", action="append", default=[], metavar="DIR",
                        help="with --summary, also take the results of another run folder")
    parser.add_argument("--start", action="append", default=[], metavar="KIND=N",
                        help="first packet index of a population")
    args = parser.parse_args(argv)

    counts = dict(FULL_COUNTS if args.suite == "full" else CI_COUNTS)
    if args.kinds:
        chosen = args.kinds.split(",")
        unknown = [kind for kind in chosen if kind not in counts]
        if unknown:
            print(f"unknown population {' '.join(unknown)}")
            print("0 passed, 1 failed")
            return 1
        counts = {kind: count for kind, count in counts.items() if kind in chosen}
    for item in args.count:
        kind, value = item.split("=")
        counts[kind] = int(value)
    if args.summary:
        records = {}
        for folder in [args.out] + args.add:
            with open(os.path.join(folder, "results.jsonl")) as handle:
                for line in filter(str.strip, handle):
                    try:
                        record = json.loads(line)
                    except json.JSONDecodeError:
                        continue
                    records.setdefault((record["kind"], record["seed"]), record)
        return summarise(list(records.values()), args)
    for path in (args.sim, args.model, args.align) if args.engine == "rtl" else (args.model, args.align):
        if not os.access(path, os.X_OK):
            print(f"cannot run {path}")
            print("0 passed, 1 failed")
            return 1

    if args.ppm_max:
        try:
            acc_chan.sweep_settings(acc_chan.packet_case("ranging", 0), args.ppm_max)
        except ValueError as error:
            print(f"cannot configure the frequency search: {error}")
            print("0 passed, 1 failed")
            return 1

    starts = dict.fromkeys(counts, 0)
    for item in args.start:
        kind, value = item.split("=")
        starts[kind] = int(value)

    # interleaved, so that a run cut short still samples every population
    jobs = []
    for index in range(max(counts.values())):
        for kind, count in counts.items():
            if index < starts[kind] or index >= count:
                continue
            seed = SEED_BASE[kind] + index
            offset_rng = np.random.default_rng([seed, 0x99])
            ppm = float(offset_rng.uniform(-args.ppm_max, args.ppm_max)) if args.ppm_max else 0.0
            jobs.append({"kind": kind, "seed": seed, "index": index, "ppm": ppm, "ppm_max": args.ppm_max,
                         "out": args.out, "sim": os.path.abspath(args.sim), "model": os.path.abspath(args.model),
                         "align": os.path.abspath(args.align), "engine": args.engine})

    os.makedirs(args.out, exist_ok=True)
    records = []
    started = time.time()
    with multiprocessing.Pool(args.jobs) as pool, open(os.path.join(args.out, "results.jsonl"), "w") as handle:
        for record in pool.imap_unordered(run_packet, jobs):
            records.append(record)
            handle.write(json.dumps(record) + "\n")
            handle.flush()
            if len(records) % 50 == 0:
                print(f"{len(records)} of {len(jobs)} packets, {time.time() - started:.0f} s", flush=True)
    return summarise(records, args)


def register_differences(record):
    """Result registers of the RTL against the model driver, with the RTL timestamp taken back to t0 zero."""
    rtl = record.get("rtl_regs") or {}
    model = record.get("model_regs") or {}
    out = []
    for name, addr in MODEL_REGS.items():
        key = f"{addr:03x}"
        if model.get(key) is None:
            out.append(f"{name} missing from the model output")
            continue
        if rtl.get(key) is None:
            out.append(f"{name} not read from the RTL")
            continue
        got, expected = rtl[key], model[key]
        if name in ("RES_TS_LO", "RES_TS_HI") and record.get("chip0") is not None:
            ts = ((rtl.get(f"{MODEL_REGS['RES_TS_HI']:03x}", 0) & 0xFF) << 32) | rtl.get(f"{MODEL_REGS['RES_TS_LO']:03x}", 0)
            if rtl.get("100", 0) & 1:
                ts = (ts - 128 * record["chip0"]) % (1 << 40)
            got = ts & 0xFFFFFFFF if name == "RES_TS_LO" else ts >> 32
        if got != expected:
            out.append(f"{name} expected 0x{expected:08x} got 0x{got:08x}")
    return out


def ci_regression(records, args, lines):
    """Every subset packet through the RTL against the model on the same input, bit for bit."""
    failed = []
    for r in sorted(records, key=lambda r: (r["kind"], r["seed"])):
        problems = []
        if "error" in r:
            problems.append(r["error"])
        elif r.get("engine", "rtl") == "rtl":
            if not r.get("tb_result"):
                problems.append("the testbench ended without a result")
            problems += [m for m in model_lines(r, args) if any(check in m for check in MODEL_CHECKS)][:4]
            problems += register_differences(r)
        if problems:
            failed.append(r["name"])
            lines.append(f"differs {r['kind']} case {r['name']} seed {r['seed']}: {'; '.join(problems)}")
    ok = not failed and bool(records)
    lines.append(f"regression: {len(records) - len(failed)} of {len(records)} packets match the model bit-exactly "
                 f"in every result register and CIR word: {'PASS' if ok else 'FAIL'}")
    for kind in ("ranging", "noise", "early", "nokey", "latency"):
        group = [r for r in records if r["kind"] == kind]
        if group:
            lines.append(f"  {kind}: {sum(judge(r) for r in group)} of {len(group)} meet the use-case rule, "
                         f"for information only")
    lines.append("the accuracy targets are measured by make accuracy, not by this subset")
    return ok


def summarise(records, args):
    offsets = max(abs(r["ppm"]) for r in records) if records else 0.0
    engines = {engine: sum(r.get("engine", "rtl") == engine for r in records) for engine in ("rtl", "model")}
    lines = [f"offsets covered: up to {offsets:g} ppm (drawn from +-{args.ppm_max:g} ppm)",
             f"packets: {engines['rtl']} through the RTL testbench, {engines['model']} through the model alone"]
    if args.ppm_max:
        try:
            sweep = acc_chan.sweep_settings(acc_chan.packet_case("ranging", 0), args.ppm_max)
            lines.append("frequency search: " + ", ".join(f"{key} {value}" for key, value in sweep.items()))
        except ValueError as error:
            lines.append(f"frequency search: {error}")
    if engines["model"]:
        lines.append("  the model engine runs the transaction-level model alone, which the top-level testbench "
                     "holds bit-exact with the RTL on every top-level case")
    frequency_report(records, args, lines)
    hostile_report(records, args, lines)
    if args.suite == "full":
        checks = [
            target_check(records, "ranging", RANGING_TARGET, lines),
            target_check(records, "cw", RANGING_TARGET, lines),
            target_check(records, "sat", RANGING_TARGET, lines),
            target_check(records, "noise", NO_FP_TARGET, lines),
            target_check(records, "early", EARLY_TARGET, lines),
            target_check(records, "nokey", NOKEY_TARGET, lines),
            target_check(records, "boost", BOOST_TARGET, lines),
            target_check(records, "boost4", BOOST_TARGET, lines),
            target_check(records, "stsonly", EARLY_TARGET, lines),
            target_check(records, "stsonly_hi", EARLY_TARGET, lines),
            target_check(records, "boost_hi", BOOST_TARGET, lines),
            target_check(records, "boost4_hi", BOOST_TARGET, lines),
            *[target_check(records, kind, None, lines) for kind in FLAG_SHARE_ONLY],
            *[shortening_check(records, kind, lines) for kind in PAIRED],
            latency_check(records, lines),
            cir_property(records, lines),
            noise_property(records, lines),
        ]
    else:
        checks = [ci_regression(records, args, lines), latency_check(records, lines), cir_property(records, lines)]
    checks = [c for c in checks if c is not None]
    if not checks:
        lines.append("no check applies to the packets of this run")
        checks = [False]
    mismatched = [r for r in records if r.get("mismatch_count")]
    against = sorted(r["name"] for r in mismatched if any(check in line for line in model_lines(r, args)
                                                          for check in MODEL_CHECKS))
    lines.append(f"packets with testbench mismatches other than the measured outcome: {len(mismatched)}, "
                 f"of which the RTL differs from the model in {len(against)}: {' '.join(against)}")
    for kind in RANGED:
        errors = [r for r in records if r["kind"] == kind and r.get("error_ns") is not None]
        if not errors:
            continue
        values = np.array([r["error_ns"] for r in errors])
        lines.append(f"{kind} error over {len(values)} results [{scope(errors)}]: mean {values.mean():.3f} ns, "
                     f"rms {np.sqrt(np.mean(values ** 2)):.3f} ns, 95th percentile of |error| "
                     f"{np.percentile(np.abs(values), 95):.3f} ns")
    for kind, what in ATTACK_NAMES.items():
        attacked = [r for r in records if r["kind"] == kind and r.get("error_ns") is not None]
        if not attacked:
            continue
        shortened = sum(r["error_ns"] < -FP_TOL_NS for r in attacked)
        far = sum(r["error_ns"] < -1.0 for r in attacked)
        worst = min(r["error_ns"] for r in attacked)
        lines.append(f"{what} [{scope(attacked)}]: reported first path earlier than the truth by more than "
                     f"{FP_TOL_NS} ns in "
                     f"{shortened} and by more than 1 ns in {far} of {len(attacked)} packets with a first path, "
                     f"earliest {worst:.2f} ns")
        fooled = [r for r in attacked if not judge(r) and r["error_ns"] < -1.0]
        if fooled:
            lines.append(f"  {len(fooled)} of them report a consistent first path more than 1 ns early, "
                         f"advance of the copy {min(r['early_advance_ns'] for r in fooled):.1f} to "
                         f"{max(r['early_advance_ns'] for r in fooled):.1f} ns")
        consistent = [r for r in attacked if not judge(r)]
        near = sum(abs(r["error_ns"]) <= 1.0 for r in consistent)
        late = sum(r["error_ns"] > 1.0 for r in consistent)
        lines.append(f"  consistent first path: {len(fooled)} more than 1 ns early, {near} within 1 ns of the truth, "
                     f"{late} more than 1 ns late")
    for kind in RANGED:
        miss_classes(records, lines, kind)
    print_misses(records, lines)
    passed = sum(bool(c) for c in checks)
    lines.append(f"{passed} passed, {len(checks) - passed} failed")
    text = "\n".join(lines)
    print(text)
    with open(os.path.join(args.out, "summary.txt"), "w") as handle:
        handle.write(text + "\n")
    return 0 if passed == len(checks) else 1


if __name__ == "__main__":
    sys.exit(main())

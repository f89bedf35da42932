#!/usr/bin/env python3
import argparse
import sys

import numpy as np

from cuwb_chan import PULSE_SPACING, SEG_UNIT, generate, read_case


def samples_of(result):
    re = result["re"].reshape(-1)
    im = result["im"].reshape(-1)
    return re + 1j * im


def preamble_lag(result, x):
    case = result["case"]
    code = result["code"]
    symbol = case["code_len"] * case["spread"]
    n = 2 * symbol
    start = 2 * result["truth"]["start_chip"]

    # average whole symbols from the second one on, then correlate circularly
    count = case["psr"] - 2
    block = x[start + n:start + n + count * n].reshape(count, n).mean(axis=0)
    reference = np.zeros(n)
    reference[2 * case["spread"] * np.arange(case["code_len"])] = code
    corr = np.fft.ifft(np.fft.fft(block) * np.conj(np.fft.fft(reference)))
    power = np.abs(corr) ** 2
    lag = int(np.argmax(power))
    off_peak = np.delete(power, [(lag + d) % n for d in range(-40, 41)])
    return lag, power[lag] / off_peak.mean()


def sts_cir(result, x):
    case = result["case"]
    truth = result["truth"]
    pulses = SEG_UNIT * case["seg_len"] // PULSE_SPACING
    polarity = np.where(result["polarity"], 1.0, -1.0)
    base = 2 * (truth["rmarker_chip"] + case["sts_offset"]) + truth["cir_base"]
    cir = np.zeros(256, dtype=complex)
    for segment in range(case["seg_count"]):
        seg_base = base + 2 * segment * (SEG_UNIT * case["seg_len"] + case["gap"])
        starts = seg_base + 2 * PULSE_SPACING * np.arange(pulses)
        signs = polarity[segment * pulses:(segment + 1) * pulses]
        window = x[starts[:, None] + np.arange(256)[None, :]]
        cir += signs @ window
    return cir


def check(result, verbose=True):
    case = result["case"]
    truth = result["truth"]
    x = samples_of(result)
    n = 2 * case["code_len"] * case["spread"]
    failures = []

    # level and saturation
    symbol = case["code_len"] * case["spread"]
    preamble = slice(2 * truth["start_chip"], 2 * (truth["start_chip"] + case["psr"] * symbol))
    rms = np.sqrt(np.mean(np.abs(x[preamble]) ** 2) / 2)
    sat_fraction = truth["sat_chips"] / truth["chips"]
    if not 4.0 < rms < 1.2 * case["adc_rms"]:
        failures.append(f"adc rms {rms:.1f} far from {case['adc_rms']}")
    if sat_fraction > 0.01:
        failures.append(f"saturated chips {sat_fraction:.3%}")

    # reference cir from the channel
    reference = np.array([float(v) for v in truth["cir_sts_re"].split(",")])
    reference = reference + 1j * np.array([float(v) for v in truth["cir_sts_im"].split(",")])
    strong_tap = int(np.argmax(np.abs(reference)))

    # a near-equal path may win under noise, so accept any tap within 1 dB of the peak
    def near_peak(tap):
        return np.abs(reference[tap % len(reference)]) >= 10 ** (-1 / 20) * np.abs(reference[strong_tap])

    # preamble peak against the strongest tap
    lag, ratio = preamble_lag(result, x)
    expected = (truth["cir_base"] + strong_tap) % n
    offset = int((lag - truth["cir_base"]) % n)
    if not any(near_peak(offset + d) for d in (-1, 0, 1)) or offset >= len(reference) - 1:
        failures.append(f"preamble peak lag {lag}, expected {expected}")
    if ratio < 20:
        failures.append(f"preamble peak to off-peak {ratio:.1f}")

    # sts cir against the floating-point one
    measured = sts_cir(result, x)
    match = np.abs(np.vdot(reference, measured)) / (np.linalg.norm(reference) * np.linalg.norm(measured))
    if match < 0.9:
        failures.append(f"sts cir match {match:.3f}")
    fp_tap = float(truth["fp_sample"]) - 2 * truth["rmarker_chip"] - truth["cir_base"]
    peak_tap = int(np.argmax(np.abs(measured)))
    if not any(near_peak(peak_tap + d) for d in (-1, 0, 1)):
        failures.append(f"sts peak tap {peak_tap}, expected {strong_tap}")

    if verbose:
        status = "ok" if not failures else "FAIL " + "; ".join(failures)
        print(f"{case['name']} seed {case['seed']}: rms {rms:.1f}, preamble lag {lag} ratio {ratio:.0f}, "
              f"sts match {match:.3f}, fp tap {fp_tap:.2f}, peak tap {peak_tap}: {status}")
    return not failures


def main(argv=None):
    parser = argparse.ArgumentParser(description="sanity check of generated channels")
    parser.add_argument("cases", nargs="+")
    parser.add_argument("--seeds", type=int, default=1, help="seeds per case, from the case seed on")
    args = parser.parse_args(argv)

    passed = failed = 0
    for path in args.cases:
        case = read_case(path)
        for offset in range(args.seeds):
            if check(generate(case, case["seed"] + offset)):
                passed += 1
            else:
                failed += 1
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())

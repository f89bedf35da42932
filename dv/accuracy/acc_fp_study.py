#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import acc_chan  # noqa: E402
import acc_ref  # noqa: E402
from acc_chan import chan  # noqa: E402

PULSES = 1024
TAPS = 256
WIN_PRE = 32
NOISE_MEAN = 1.9e7
LOG_TABLE = np.floor(64 * np.log2(1 + (2 * np.arange(64) + 1) / 128) + 0.5).astype(np.int64)


def sts_cir(seed, rng):
    # ranging channel of the given seed, one segment, 15 dB first-path SNR
    case = dict(chan.DEFAULTS, **acc_chan.RANGING)
    delays, gains = chan.make_paths(case, chan.streams(seed)["channel"])
    polarity = rng.choice([-1.0, 1.0], size=PULSES)
    place = WIN_PRE - int(np.floor(delays[0]))
    length = 16 * PULSES + TAPS + 200
    train = np.zeros(length, dtype=complex)
    train[16 * np.arange(PULSES)] = polarity
    samples = np.convolve(train, chan.response(np.arange(-40, 200), delays, gains))[40:40 + length]
    noise = PULSES * abs(gains[0]) ** 2 / 10 ** (acc_chan.FP_SNR_DB / 10)
    samples += np.sqrt(noise / 2) * (rng.standard_normal(length) + 1j * rng.standard_normal(length))
    index = 16 * np.arange(PULSES)[:, None] - place + np.arange(TAPS)[None, :]
    window = np.where(index >= 0, samples[np.clip(index, 0, length - 1)], 0)
    power = np.abs(polarity @ window) ** 2 * NOISE_MEAN / (PULSES * noise)
    return acc_ref.pack(np.floor(power)), delays[0] + place


def mant_shift(code):
    exponent = code >> 10
    return np.where(exponent == 0, code & 1023, 1024 + (code & 1023)), np.maximum(exponent - 1, 0)


def log_code(code):
    return 64 * (code >> 10) + LOG_TABLE[(code & 1023) >> 4]


def pair_code(a, b):
    hi_mant, hi_shift = mant_shift(np.maximum(a, b))
    lo_mant, lo_shift = mant_shift(np.minimum(a, b))
    total = hi_mant + (lo_mant >> (hi_shift - lo_shift))
    return acc_ref.pack(np.ldexp(total.astype(np.float64), hi_shift))


def first_path(codes, noise_factor, run_len, pairs, log_fit, peak_frac=4):
    rows = np.arange(codes.shape[0])
    span = np.arange(TAPS)[None, :]
    noise = acc_ref.noise_code(acc_ref.lin(codes[:, acc_ref.noise_start(WIN_PRE):]))
    peak_index = np.argmax(codes, axis=1)
    peak = codes[rows, peak_index]
    thr = np.maximum(acc_ref.pack(np.floor(acc_ref.lin(noise) * noise_factor / 8)),
                     acc_ref.pack(np.floor(acc_ref.lin(peak) * peak_frac / 256)))
    following = np.concatenate([codes[:, 1:], np.zeros_like(codes[:, :1])], axis=1)
    above = (pair_code(codes, following) if pairs else codes) >= thr[:, None]

    run = span <= peak_index[:, None]
    for k in range(run_len):
        run &= np.concatenate([above[:, k:], np.zeros_like(above[:, :k])], axis=1)
    found = run.any(axis=1) & (peak >= thr)
    start = np.argmax(run, axis=1)
    desc = np.concatenate([following[:, :-1] <= codes[:, :-1], np.ones_like(above[:, :1])], axis=1)
    tap = np.argmax(desc & (span >= start[:, None]), axis=1)

    a = codes[rows, np.maximum(tap - 1, 0)]
    b = codes[rows, tap]
    c = following[rows, tap]
    if log_fit:
        va, vb, vc = log_code(a), log_code(b), log_code(c)
    else:
        (ma, sa), (mb, sb), (mc, sc) = mant_shift(a), mant_shift(b), mant_shift(c)
        va, vb, vc = ma >> (sb - sa), mb, mc >> (sb - sc)
    den = 2 * vb - va - vc
    step = np.where(den > 0, (64 * np.minimum(np.abs(vc - va), den) + den) // np.maximum(2 * den, 1), 0)
    step = np.where((va > vb) | (vc > vb), 32, step)
    step = np.where((tap == 0) | (tap == TAPS - 1), 0, step)
    position = tap + np.where(vc >= va, step, -step) / 64
    return np.where(found, position, np.nan)


def main():
    parser = argparse.ArgumentParser(description="first-path rule and threshold study")
    parser.add_argument("--seed", type=int, default=500000, help="first channel seed")
    parser.add_argument("--channels", type=int, default=3000)
    parser.add_argument("--noise", type=int, default=400000, help="noise-only CIRs")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    drawn = [sts_cir(args.seed + k, rng) for k in range(args.channels)]
    codes = np.array([d[0] for d in drawn])
    truth = np.array([d[1] for d in drawn])
    noise_codes = acc_ref.pack(np.floor(NOISE_MEAN * rng.exponential(size=(args.noise, TAPS))))

    print("statistic fit     NOISE_FACTOR RUN_LEN  within 0.3 ns  late >1 ns  early >1 ns  noise-only with a path")
    for pairs, log_fit, factor, run_len in [(False, False, 0x60, 2), (True, False, 0xB0, 1), (True, True, 0xA0, 1),
                                            (True, True, 0xB0, 1), (True, True, 0xC0, 1), (True, True, 0xB0, 2)]:
        error = (first_path(codes, factor, run_len, pairs, log_fit) - truth) * acc_ref.TAP_NS
        false = sum(int(np.sum(~np.isnan(first_path(part, factor, run_len, pairs, log_fit))))
                    for part in np.array_split(noise_codes, max(1, args.noise // 40000)))
        print(f"{'pair' if pairs else 'tap':9s} {'log' if log_fit else 'linear':9s} {factor / 8:5.1f} {run_len:10d} "
              f"{100 * np.mean(np.abs(error) <= 0.3):11.2f}% {np.sum(error > 1):11d} {np.sum(error < -1):12d} "
              f"{false / args.noise:18.2e}")


if __name__ == "__main__":
    main()

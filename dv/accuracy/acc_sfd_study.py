#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "chan"))
import cuwb_chan as chan  # noqa: E402

# reference leak 2^-REF_SHIFT, so the reference settles at 2^REF_SHIFT symbol amplitudes
REF_SHIFT = 2

# example patterns of the SFD chapter
EXAMPLE8 = np.array([0, 1, 0, -1, 1, 0, 0, -1])
EXAMPLE64 = np.repeat(EXAMPLE8, 8)

# lowest despread SNR per symbol of the requirements, a ternary code of 64
# non-zero elements against 1,024 STS pulses at 15 dB (study snr gives 5.9 dB
# for the m-sequences of 127 elements that the ranging runs use)
LOWEST_SNR_DB = 3.0
RANGING_SNR_DB = 5.9

# slip fade of a multipath preamble at 40 ppm, 3 to 1 over about 25 symbols
FADE_PERIOD = 25
FADE_DEPTH = 3.0


def symbol_snr_db(seeds):
    # despread SNR of one preamble symbol of the ranging population at the
    # strongest sample, for the 15 dB first-path SNR after 1,024 STS pulses
    case = dict(chan.DEFAULTS, code_len=127, spread=4, channel="multipath")
    result = []
    for seed in seeds:
        delays, gains = chan.make_paths(case, chan.streams(seed)["channel"])
        fp_power = np.max(np.abs(chan.response(np.round(delays[0]) + np.arange(-1, 2), delays, gains)) ** 2)
        noise = 1024 * fp_power / 10 ** 1.5
        lags = np.arange(np.floor(delays.min()) - 4, np.ceil(delays.max()) + 5)
        peak = np.max(np.abs(chan.response(lags, delays, gains)) ** 2)
        result.append(10 * np.log10(127 * peak / noise))
    return np.array(result)


def make_pattern(length, seed):
    return chan.make_sfd(length, np.random.default_rng(seed))[0]


def stream(rng, count, pre, pattern, snr_db, rot_deg, fade, sts, turn=None):
    # complex symbol values with unit noise power; preamble symbols 1..pre,
    # then the pattern (if any), then STS or noise
    length = pre + 200
    amp = 10 ** (snr_db / 20)
    sign = np.zeros(length)
    sign[:pre] = 1.0
    if pattern is not None:
        sign[pre:pre + len(pattern)] = pattern
    level = np.ones((count, length))
    if fade:
        start = rng.integers(0, FADE_PERIOD, size=(count, 1))
        position = (np.arange(length)[None, :] + start) % FADE_PERIOD
        level = 1.0 - (1.0 - 1.0 / FADE_DEPTH) * position / (FADE_PERIOD - 1)
    steps = np.full(length, np.deg2rad(rot_deg))
    if turn is not None:
        # the first symbols turn faster, as before the estimate command
        steps[:turn[1]] += np.deg2rad(turn[0])
    phase = rng.uniform(0, 2 * np.pi, size=(count, 1)) + np.concatenate([[0.0], np.cumsum(steps[:-1])])[None, :]
    value = amp * level * sign[None, :] * np.exp(1j * phase)
    noise = (rng.standard_normal((count, length)) + 1j * rng.standard_normal((count, length))) / np.sqrt(2)
    if sts and pattern is not None:
        tail = pre + len(pattern)
        noise[:, tail:] *= np.sqrt(1 + amp ** 2 / 2)
    return value + noise


def search(v, pattern, thr, loss_frac, loss_count, timeout, stop=True, first=1, shift=None, old=False, hold=False,
           settle=None, floor=1.0):
    # floating-point form of the decision: returns, per packet, the symbol of
    # the first match (0 for none), the loss symbol and the per-window pass
    # flags when stop is False
    count, length = v.shape
    shift = REF_SHIFT if shift is None else shift
    gain = 2.0 ** shift
    settle = 2 ** (shift + 1) if settle is None else settle
    k = len(pattern)
    plus = pattern == 1
    minus = pattern == -1
    n_p = plus.sum()
    n_n = minus.sum()
    n = n_p + n_n
    weight = np.where(plus, 1.0, np.where(minus, -1.0, -1.0))
    ref = np.zeros(count, dtype=complex)
    spread = np.zeros(count)
    previous = np.zeros(count, dtype=complex)
    kept = np.zeros(count, dtype=int)
    lost_count = np.zeros(count, dtype=int)
    match_at = np.zeros(count, dtype=int)
    loss_at = np.zeros(count, dtype=int)
    live = np.ones(count, dtype=bool)
    passes = np.zeros((count, length + 1), dtype=bool)
    v = v.copy()
    for j in range(first, min(length, timeout) + 1):
        if not old:
            # clip on arrival to the bound that the settled reference gives
            part = np.maximum(np.abs(ref.real), np.abs(ref.imag))
            bits = np.where(part >= 1, np.floor(np.log2(np.maximum(part, 1))) + 1, 0)
            bound = 2.0 ** np.maximum(0, bits - shift + 1)
            clip = (kept >= settle)[:, None]
            arrived = v[:, j - 1:j]
            clipped = np.clip(arrived.real, -bound[:, None], bound[:, None]) + 1j * np.clip(arrived.imag, -bound[:, None], bound[:, None])
            v[:, j - 1:j] = np.where(clip, clipped, arrived)
        enter = j - k
        if enter >= first:
            u = v[:, enter - 1]
            if old:
                ref = ref + u
            else:
                proj = gain * np.real(u * np.conj(ref))
                lost = proj < loss_frac * np.abs(ref) ** 2
                if floor:
                    # the reference must stand above the mean step between entering symbols
                    step = np.where(enter > first, np.abs(u - previous), 0.0)
                    spread = spread - spread / gain + step
                    previous = u
                settled = kept >= settle
                lost &= settled
                lost_count = np.where(lost, lost_count + 1, np.maximum(lost_count - 1, 0))
                keep = ~lost & ((lost_count == 0) | (not hold))
                kept = np.where(keep, kept + 1, kept)
                ref = np.where(keep, ref - ref / gain + u, ref)
        lo = j - k + 1
        window = np.zeros((count, k), dtype=complex)
        take = max(lo, first)
        window[:, take - lo:] = v[:, take - 1:j]
        a = window[:, plus].sum(axis=1)
        b = -window[:, minus].sum(axis=1)
        total = window @ weight
        if old:
            # previous rule, normalized by the window magnitude
            energy = np.abs(window).sum(axis=1) * np.abs(ref)
            scale = n
            total = a + b
        else:
            energy = np.abs(ref) ** 2 / gain
            scale = n
        ok = np.real(total * np.conj(ref)) > thr * energy * (scale if not old else 1)
        if not old:
            ok &= kept >= settle
            if floor:
                ok &= np.abs(ref) >= floor * spread
        for size, cls in ((n_p, a), (n_n, b)):
            proj = np.real(cls * np.conj(ref))
            if size == 0:
                continue
            if size <= 2:
                ok &= proj > 0
            else:
                ok &= proj > 0.5 * thr * energy * (size if not old else size / n)
        passes[:, j] = ok
        gone = (loss_at == 0) & (loss_count > 0) & (lost_count >= loss_count)
        if not stop:
            loss_at[gone] = j
        if stop:
            hit = live & ok
            match_at[hit] = j
            live &= ~ok
            gone = live & (loss_count > 0) & (lost_count >= loss_count)
            loss_at[gone] = j
            live &= ~gone
            if not live.any():
                break
    return match_at, loss_at, passes


def decoy_run(args, rng, snr_db, pattern, rot_deg, fade, loss_frac, loss_count, pre=64, **rule):
    # decoy preamble of pre symbols, confirmed at a random symbol, then noise
    v = stream(rng, args.count, pre, None, snr_db, rot_deg, fade, False)
    first = rng.integers(1, pre // 2)
    # every window that lies wholly on noise and ends before the loss exit
    match_at, loss_at, passes = search(v[:, first - 1:], pattern, args.thr, loss_frac, loss_count, 10 ** 6,
                                       stop=False, **rule)
    end = pre - first + 1
    k = len(pattern)
    symbol = np.arange(passes.shape[1])[None, :]
    judged = (symbol >= end + k) & ((loss_at[:, None] == 0) | (symbol <= loss_at[:, None]))
    hits = int((passes & judged).sum())
    total = int(judged.sum())
    match_at, loss_at, _ = search(v[:, first - 1:], pattern, args.thr, loss_frac, loss_count, 10 ** 6, **rule)
    return hits / max(total, 1), hits, total, match_at, loss_at, end


def packet_run(args, rng, snr_db, pattern, rot_deg, fade, loss_frac, loss_count, pre=64, timeout=400, **rule):
    v = stream(rng, args.count, pre, pattern, snr_db, rot_deg, fade, True)
    first = rng.integers(1, max(2, pre - 40))
    match_at, loss_at, _ = search(v[:, first - 1:], pattern, args.thr, loss_frac, loss_count, timeout, **rule)
    aligned = pre - first + 1 + len(pattern)
    return {
        "aligned": np.mean(match_at == aligned),
        "early": np.mean((match_at > 0) & (match_at < aligned)),
        "late": np.mean(match_at > aligned),
        "loss": np.mean((match_at == 0) & (loss_at > 0)),
        "preloss": np.mean((match_at == 0) & (loss_at > 0) & (loss_at < aligned)),
        "none": np.mean((match_at == 0) & (loss_at == 0)),
    }


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=2000)
    parser.add_argument("--thr", type=float, default=0.5)
    parser.add_argument("--loss-frac", type=float, default=0.375)
    parser.add_argument("--ref-shift", type=int, default=REF_SHIFT)
    parser.add_argument("--loss-count", type=int, default=8)
    parser.add_argument("--study", default="snr")
    parser.add_argument("--pre", type=int, default=64)
    parser.add_argument("--rule", choices=("new", "old"), default="new")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    if args.study == "snr":
        snr = symbol_snr_db(range(100000, 100000 + args.count))
        print(f"symbol SNR dB: min {snr.min():.2f} 1% {np.percentile(snr, 1):.2f} "
              f"5% {np.percentile(snr, 5):.2f} median {np.median(snr):.2f}")
        return

    patterns = {
        "k4": make_pattern(4, args.seed + 11),
        "k8": make_pattern(8, args.seed + 12),
        "k16": make_pattern(16, args.seed + 13),
        "k64": make_pattern(64, args.seed + 14),
        "std4": np.array([-1, -1, 1, -1]),
        "std8": EXAMPLE8,
    }

    if args.study == "tune":
        # reference leak, loss fraction and count, on genuine packets under
        # fade and rotation and on decoys followed by noise
        conditions = ((RANGING_SNR_DB, 0.0, True), (RANGING_SNR_DB, 5.6, False), (RANGING_SNR_DB, 2.8, True),
                      (10.0, 0.0, True), (10.0, 5.6, True))
        settings = [(shift, frac, cnt, False) for shift in (1, 2, 3) for frac in (0.25, 0.375, 0.5) for cnt in (4, 8, 12)]
        settings.append((2, 0.375, 8, True))
        for shift, frac, cnt, hold in settings:
            row = [f"shift {shift} frac {frac:.3f} count {cnt:2d}{' hold' if hold else ''}:"]
            for snr_db, rot, fade in conditions:
                res = packet_run(args, rng, snr_db, patterns["k8"], rot, fade, frac, cnt, shift=shift, hold=hold)
                row.append(f"{res['aligned']:.3f}/{res['preloss']:.3f}")
            for snr_db in (RANGING_SNR_DB, 10.0):
                per_symbol, _, _, match_at, loss_at, end = decoy_run(
                    args, rng, snr_db, patterns["k8"], 0.0, False, frac, cnt, shift=shift, hold=hold)
                row.append(f"decoy {per_symbol:.1e} {np.mean(match_at > 0):.3f}")
            print(" ".join(row))
        return

    if args.study == "false":
        for name, pattern in patterns.items():
            for snr_db in (LOWEST_SNR_DB, RANGING_SNR_DB, 10.0, 20.0):
                per_symbol, hits, total, match_at, loss_at, end = decoy_run(
                    args, rng, snr_db, pattern, 0.0, False, args.loss_frac, args.loss_count, shift=args.ref_shift,
                    old=args.rule == "old")
                delay = np.where(loss_at > 0, loss_at - end, -1)
                false = np.mean((match_at > 0) & ((loss_at == 0) | (match_at < loss_at)))
                print(f"{name} {snr_db:4.1f} dB: false match per noise window {per_symbol:.2e} ({hits}/{total}), "
                      f"match before exit {false:.4f}, exit after end p50 {np.median(delay):.0f} "
                      f"p99 {np.percentile(delay, 99):.0f}")
        return

    if args.study == "detect":
        extra = {"ex64": EXAMPLE64, "pp-p": np.array([1, 1, -1, 1]),
                 "pp0p": np.array([1, 1, 0, 1])}
        for name, pattern in {**patterns, **extra}.items():
            thr_list = [args.thr] if name != "ex64" else [0.5, 224 / 256, 240 / 256]
            for thr in thr_list:
                saved = args.thr
                args.thr = thr
                for snr_db in (LOWEST_SNR_DB, RANGING_SNR_DB, 10.0, 20.0):
                    for rot in (0.0, 2.8, 5.6):
                        for fade in (False, True):
                            res = packet_run(args, rng, snr_db, pattern, rot, fade, args.loss_frac, args.loss_count,
                                             shift=args.ref_shift, pre=args.pre, old=args.rule == "old")
                            print(f"{name} thr {thr:.3f} {snr_db:4.1f} dB rot {rot:3.1f} fade {int(fade)}: "
                                  + " ".join(f"{key} {val:.3f}" for key, val in res.items()))
                args.thr = saved
        return

    if args.study == "start":
        # a search that starts on noise, as after a false confirmation or a
        # confirmation at the very end of a preamble, with and without the
        # step floor of the reference
        for floor in (0.0, 1.0):
            for lead in (0, 1, 2, 4):
                rng_lead = np.random.default_rng(args.seed + lead)
                v = stream(rng_lead, args.count, lead, None, 20.0, 0.0, False, False)
                match_at, loss_at, _ = search(v, patterns["k8"], args.thr, args.loss_frac, args.loss_count, 400,
                                              shift=args.ref_shift, floor=floor)
                print(f"floor {floor} preamble symbols {lead}: match {np.mean(match_at > 0):.3f} "
                      f"loss {np.mean(loss_at > 0):.3f} loss median {np.median(loss_at[loss_at > 0]):.0f}")
        return

    if args.study == "rotate":
        # symbols that turn before the estimate command, a new run at the
        # command or none
        for snr_db in (RANGING_SNR_DB, 10.0, 40.0):
            for rot in (11.25, 22.5):
                for restart in (False, True):
                    v = stream(rng, args.count, 120, EXAMPLE8, snr_db, 0.0, False, True, turn=(rot, 12))
                    first = 13 if restart else 1
                    match_at, loss_at, _ = search(v[:, first - 1:], EXAMPLE8, args.thr, args.loss_frac,
                                                  args.loss_count, 400, shift=args.ref_shift)
                    aligned = 120 - first + 1 + len(EXAMPLE8)
                    print(f"{snr_db:4.1f} dB {rot:5.2f} degrees new run {int(restart)}: "
                          f"early {np.mean((match_at > 0) & (match_at < aligned)):.3f} "
                          f"aligned {np.mean(match_at == aligned):.3f} loss {np.mean((match_at == 0) & (loss_at > 0)):.3f}")
        return

    if args.study == "long":
        # the 64-symbol example pattern of the SFD chapter
        for shift in (2, 3):
            for thr in (208 / 256, 224 / 256, 240 / 256):
                args.thr = thr
                row = [f"shift {shift} thr {round(thr * 256)}:"]
                for snr_db in (RANGING_SNR_DB, 10.0, 15.0, 20.0):
                    res = packet_run(args, rng, snr_db, EXAMPLE64, 0.0, False, args.loss_frac, args.loss_count,
                                     shift=shift, pre=128)
                    row.append(f"{snr_db:.1f} dB {res['aligned']:.3f}/{res['early']:.3f}/{res['late']:.3f}")
                print(" ".join(row))
        return


if __name__ == "__main__":
    main()

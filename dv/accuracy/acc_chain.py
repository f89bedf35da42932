#!/usr/bin/env python3
import argparse
import math
import multiprocessing
import os
import sys
from collections import Counter

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import acc_chan  # noqa: E402
import acc_fp_study  # noqa: E402
import acc_ref  # noqa: E402
from acc_chan import chan  # noqa: E402

# packet of the ranging population at 40 ppm
CODE_LEN = 127
SPREAD = 4
N = 2 * CODE_LEN * SPREAD
BLOCK = 8 * N
PSR = acc_chan.SWEEP_PSR
SFD_LEN = 8
STS_PULSES = 1024
STS_OFFSET = 2 * acc_chan.RANGING["sts_offset"]
WIN_PRE = acc_chan.RANGING["win_pre"]
RX_MARGIN = 2 * 8192

# increment units per turn per block, and carrier turns per sample per unit offset
INC_TURN = 2 ** 24 / BLOCK
CARRIER_RATIO = 8.0

# current acquisition settings at 40 ppm
DET_FACTOR = 8.0
CONF_FACTOR = 7.0
BIN_STEP = 2 ** 23 // (8 * CODE_LEN * SPREAD)
BIN_COUNT = 6
SFD_THR = 0.5
SFD_TIMEOUT = PSR + SFD_LEN
PRE_BLK_MAX = 64
STRONG = 8

# block timing, in samples after the block start
CONFIRM_DELAY = 5402
DECIDE_LEAD = 192

# first-path defaults
FP_FACTOR = 0xB0


def angle(z):
    return float(np.angle(z)) / (2 * np.pi)


def circular(x):
    return (x + N / 2) % N - N / 2


class Design:
    def __init__(self, name, **fields):
        self.name = name
        self.loop = "phase"
        self.fd_gears = ()
        self.fd_lock = 6
        self.aligner = "sample"
        for key, value in fields.items():
            if not hasattr(self, key):
                raise ValueError(key)
            setattr(self, key, value)


CURRENT = Design("current")


class Packet:
    def __init__(self, seed, ppm):
        case = dict(chan.DEFAULTS, **acc_chan.RANGING)
        streams = chan.streams(seed)
        self.seed = seed
        self.ppm = ppm
        self.eps = ppm * 1e-6
        self.delays, self.gains = chan.make_paths(case, streams["channel"])
        self.sfd, _ = chan.make_sfd(SFD_LEN, streams["sfd"])
        self.start = 2 * int(streams["start"].integers(case["start_chips_min"], case["start_chips_max"] + 1))
        fp_power = np.max(np.abs(chan.response(np.round(self.delays[0]) + np.arange(-1, 2), self.delays,
                                               self.gains)) ** 2)
        self.noise = STS_PULSES * fp_power / 10 ** (acc_chan.FP_SNR_DB / 10)
        self.strongest = self.delays[int(np.argmax(np.abs(self.gains)))]
        self.rmarker_tx = self.start + (PSR + SFD_LEN) * N
        self.end_label = self.rmarker_tx + STS_OFFSET + 16 * STS_PULSES + RX_MARGIN

    def content(self, index):
        if 0 <= index < PSR:
            return 1.0
        if PSR <= index < PSR + SFD_LEN:
            return float(self.sfd[index - PSR])
        return 0.0

    def weight(self, tx_start):
        pos = (tx_start - self.start - self.strongest) / N
        first = math.floor(pos)
        frac = pos - first
        return (1 - frac) * self.content(first) + frac * self.content(first + 1)

    def response(self, lags, delta):
        offset = circular(lags[:, None] - (self.start + self.delays[None, :] + delta))
        return np.sum(chan.pulse_shape(offset / 2.0) * self.gains, axis=1)


class Receiver:
    def __init__(self, packet, design, rng):
        self.pkt = packet
        self.design = design
        self.rng = rng
        self.inc = {}
        self.jump = {}
        self.theta0 = {0: 0.0}
        self.align_on = None
        self.u_start = {}
        self.fd_block = []

    # residual carrier of block m in turns per sample
    def omega(self, m):
        return CARRIER_RATIO * self.pkt.eps - self.inc[m] / 2 ** 24

    def theta_start(self, m):
        if m not in self.theta0:
            prev = self.theta_start(m - 1)
            self.theta0[m] = prev + self.omega(m - 1) * BLOCK - self.jump.get(m, 0.0)
        return self.theta0[m]

    def theta(self, label):
        m = int(label // BLOCK)
        return self.theta_start(m) + self.omega(m) * (label - m * BLOCK)

    # aligner drift sum in samples since it started
    def drift_sum(self, label):
        if self.align_on is None or label < self.align_on:
            return 0.0
        m0 = int(self.align_on // BLOCK)
        m = int(label // BLOCK)
        total = 0.0
        for k in range(m0, m + 1):
            lo = max(self.align_on, k * BLOCK)
            hi = min(label, (k + 1) * BLOCK)
            if hi > lo:
                total += (hi - lo) * self.inc[k] / 2 ** 24 / CARRIER_RATIO
        return total

    def slip(self, label):
        if self.align_on is None or label < self.align_on:
            return 0
        return math.floor(self.drift_sum(label) + 0.5)

    def delta(self, label):
        return -self.pkt.eps * label + self.slip(label)

    def block_cir(self, m):
        pkt = self.pkt
        scale = math.sqrt(8 * CODE_LEN * pkt.noise / 2)
        cir = scale * (self.rng.standard_normal(N) + 1j * self.rng.standard_normal(N))
        base = int(round(pkt.start + pkt.delays[0] + self.delta(m * BLOCK)))
        lags = np.arange(base - 40, base + 216) % N
        loss = np.sinc(self.omega(m) * N)
        for f in range(8):
            lo = m * BLOCK + f * N
            mid = lo + N / 2
            delta = self.delta(mid)
            w = pkt.weight(lo - delta)
            if w == 0.0:
                continue
            amp = CODE_LEN * w * loss * np.exp(2j * np.pi * self.theta(mid))
            cir[lags] += amp * pkt.response(lags, delta)
        return cir

    def symbol(self, start):
        pkt = self.pkt
        mid = start + N / 2
        delta = self.delta(mid)
        index = math.floor((start - delta - pkt.start - pkt.strongest) / N + 0.5)
        value = pkt.content(index)
        noise = math.sqrt(CODE_LEN * pkt.noise / 2) * complex(self.rng.standard_normal(), self.rng.standard_normal())
        if value == 0.0:
            return noise, index
        m = int(mid // BLOCK)
        loss = np.sinc(self.omega(m) * N)
        lag = np.array([start % N])
        amp = CODE_LEN * value * loss * np.exp(2j * np.pi * self.theta(mid))
        return amp * pkt.response(lag, delta)[0] + noise, index


FD_LAG_TOL = acc_chan.SWEEP_LAG_TOL

# aligners compared on every packet with --study
STUDY = False
STUDY_VARIANTS = ("sample", "hysteresis", "linear", "cubic", "quintic", "ideal", "no_freq")

# hardware scale of a block CIR component, from 24 LSB rms ADC noise in quarter LSB
HW_NOISE = 96.0


def scale_shift(values, pkt):
    peak = np.max(np.abs(np.concatenate([values.real, values.imag]))) * HW_NOISE / math.sqrt(pkt.noise / 2)
    return max(0, int(peak).bit_length() - 11)


def block_stats(cir):
    power = np.abs(cir) ** 2
    peak = int(np.argmax(power))
    window = (peak + np.arange(-3, 4)) % N
    mean = (np.sum(power) - np.sum(power[window])) / (N - 7)
    strong = np.argsort(-power, kind="stable")[:STRONG]
    return {"power": power, "peak": peak, "mean": mean, "strong": strong, "cir": cir}


def sfd_decide(window, reference, pattern):
    pos = pattern > 0
    neg = pattern < 0
    a = np.sum(window[pos])
    b = -np.sum(window[neg])
    mag = np.sum(np.abs(window))
    r = reference
    if mag == 0 or r == 0:
        return False
    rhs = SFD_THR * mag * abs(r)
    lhs_p = (a * np.conj(r)).real
    lhs_n = (b * np.conj(r)).real
    n_p, n_n = int(np.sum(pos)), int(np.sum(neg))
    n = n_p + n_n

    def passes(count, lhs):
        if count == 0:
            return True
        if count <= 2:
            return lhs > 0
        return lhs > 0.5 * count / n * rhs

    return lhs_p + lhs_n > rhs and passes(n_p, lhs_p) and passes(n_n, lhs_n)


def pre_first_path(pre):
    power = np.abs(pre) ** 2
    peak = int(np.argmax(power))
    tail = power[(peak + np.arange(300, 800)) % N]
    noise = np.median(tail)
    pair = power + np.roll(power, -1)
    thr = max(FP_FACTOR / 8 * noise, power[peak] / 64)
    for back in range(200, -1, -1):
        lag = (peak - back) % N
        if pair[lag] >= thr:
            while power[(lag + 1) % N] > power[lag] and lag != peak:
                lag = (lag + 1) % N
            return lag
    return peak


def run_packet(seed, ppm, design):
    pkt = Packet(seed, ppm)
    rng = np.random.default_rng([seed, 0x5A])
    rx = Receiver(pkt, design, rng)

    state = {"confirmed": False, "candidate": None, "bin": 0, "dwell": 1, "restart": False,
             "closed": set()}
    stats = {}
    log = {"confirm_block": None, "confirms": 0, "timeouts": 0, "false_det": 0}
    inc_start = 0.0
    rx.inc[0] = inc_start

    def bin_inc(j):
        k = (j + 1) // 2 if j % 2 else -(j // 2)
        return inc_start + k * BIN_STEP

    conf = None
    symbols = []
    next_symbol = None
    sfd_hist = []
    match = None
    qual = None
    loop = None
    pre_cir = None
    pre_count = 0
    last_block = int(pkt.end_label // BLOCK) + 1
    m = 1
    while m <= last_block:
        frozen = match is not None
        # outcome of block m-2
        b = m - 2
        if b >= 0 and b in stats and not frozen:
            st = stats[b]
            evaluated = not state["confirmed"] and st.get("searching", False)
            if evaluated:
                det = st["power"][st["peak"]] > DET_FACTOR * st["mean"]
                closed = b in state["closed"]
                cand = state["candidate"]
                if cand is not None:
                    cand_ok = st["power"][cand] > CONF_FACTOR * st["mean"] and not closed
                    if cand_ok:
                        near = [(cand + d) % N for d in (-1, 0, 1)]
                        q = max(near, key=lambda lag: (st["power"][lag], -lag))
                        state["confirmed"] = True
                        state["candidate"] = None
                        log["confirms"] += 1
                        if log["confirm_block"] is None:
                            log["confirm_block"] = b
                        conf = {"block": b, "lag": q, "label": (b + 1) * BLOCK + CONFIRM_DELAY,
                                "inc": rx.inc[b], "est": None}
                        if rx.align_on is None:
                            rx.align_on = conf["label"]
                        next_symbol = b * BLOCK + q
                        while next_symbol < conf["label"] + 128:
                            next_symbol += N
                        symbols = []
                        sfd_hist = []
                    else:
                        log["false_det"] += 1
                        state["candidate"] = st["peak"] if det and not closed else None
                elif det and not closed:
                    state["candidate"] = st["peak"]

        # symbols and block m-1
        if m - 1 >= 0:
            stats[m - 1] = block_stats(rx.block_cir(m - 1))
            stats[m - 1]["searching"] = not state["confirmed"]
            stats[m - 1]["bin"] = state["bin"]
        if conf is not None and match is None:
            while next_symbol + N <= m * BLOCK:
                value, index = rx.symbol(next_symbol)
                symbols.append((next_symbol, value, index))
                sfd_hist.append(value)
                j = len(sfd_hist)
                reference = np.sum(sfd_hist[:-SFD_LEN]) if j > SFD_LEN else 0
                done_label = next_symbol + N + 116
                if j >= SFD_LEN and sfd_decide(np.array(sfd_hist[-SFD_LEN:]), reference, pkt.sfd):
                    match = {"label": done_label, "symbol": next_symbol, "index": index}
                    break

                # timeout, then the sweep starts again
                if j >= SFD_TIMEOUT:
                    log["timeouts"] += 1
                    state["confirmed"] = False
                    state["candidate"] = None
                    state["restart"] = True
                    conf = None
                    qual = None
                    loop = None
                    pre_cir = None
                    pre_count = 0
                    break
                next_symbol += N

        # commands at boundary m
        inc = rx.inc[m - 1]
        jump = 0.0
        if match is None or match["label"] > m * BLOCK - 30:
            if not state["confirmed"]:
                if state["restart"]:
                    state.update(bin=0, dwell=1, restart=False)
                    inc = bin_inc(0)
                    state["closed"].add(m - 1)
                elif state["dwell"] >= 2 and state["candidate"] is None:
                    state["bin"] = (state["bin"] + 1) % (BIN_COUNT + 1)
                    state["dwell"] = 1
                    inc = bin_inc(state["bin"])
                    state["closed"].add(m - 1)
                else:
                    state["dwell"] = min(3, state["dwell"] + 1)
            elif conf is not None:
                b = conf["block"]
                if m == b + 3:
                    u = stats[b]["cir"][stats[b]["strong"]]
                    v = stats[b + 1]["cir"][stats[b]["strong"]]
                    te = angle(np.sum(v * np.conj(u)))
                    ys = [s[1] for s in symbols if s[0] + N <= m * BLOCK - DECIDE_LEAD]
                    tf = alias(te, ys)
                    conf["est"] = tf
                    conf["te"] = te
                    conf["alias_symbols"] = len(ys)
                    inc = conf["inc"] + tf * INC_TURN
                    conf["est_residual"] = (CARRIER_RATIO * pkt.eps * 2 ** 24 - inc) / INC_TURN
                    qual = {"ref": None, "mean": None, "restart": m * BLOCK}
                    loop = {"inc": inc, "ref_block": None, "q": None, "n": 0, "fd": 0, "locked": design.loop == "phase"}
                elif m > b + 3 and loop is not None:
                    cmd = loop_step(rx, stats, symbols, conf, qual, loop, m, design)
                    if cmd is not None:
                        inc, jump = cmd
        rx.inc[m] = inc
        rx.jump[m] = jump
        rx.theta_start(m)

        # preamble CIR from qualified blocks
        if conf is not None and qual is not None and (m - 2) in stats and stats[m - 2].get("qualified") \
                and pre_count < PRE_BLK_MAX and match is None:
            c = stats[m - 2]["cir"]
            pre_cir = c.copy() if pre_cir is None else pre_cir + c
            pre_count += 1

        if match is not None and m * BLOCK > match["label"] + 2 * BLOCK:
            break
        m += 1

    result = {"seed": seed, "ppm": ppm, "log": log, "conf": conf, "match": match, "pre_count": pre_count,
              "loop": {key: value for key, value in (loop or {}).items() if key.startswith("residual")}}
    result["residual_hz"] = None
    if match is not None:
        mb = int(match["label"] // BLOCK)
        result["residual"] = rx.omega(mb) * BLOCK
        result["residual_hz"] = rx.omega(mb) * 998.4e6
        result["freq_err_lsb"] = (CARRIER_RATIO * pkt.eps * 2 ** 24 - rx.inc[mb])
        right = match["index"] == PSR + SFD_LEN - 1
        result["sfd_right"] = right
        if right:
            result["sts"] = sts_stage(rx, pkt, match, conf, pre_cir, design, seed)
    else:
        last = max(rx.inc)
        result["residual"] = rx.omega(last) * BLOCK
    return result


def alias(te, ys):
    if len(ys) < 2:
        return te
    y = np.array(ys)
    y1 = np.sum(y[1:] * np.conj(y[:-1]))
    c1 = 8 * angle(y1)
    c = c1
    if len(y) >= 4:
        z = (y[:-1] + y[1:]) / 2
        y2 = np.sum(z[2:] * np.conj(z[:-2]))
        c2 = 4 * angle(y2)
        c = c2 + 4 * math.floor((c1 - c2 + 2) / 4)
    k = max(-3, min(3, math.floor(c - te + 0.5)))
    return te + k


def loop_step(rx, stats, symbols, conf, qual, loop, m, design):
    q = m - 2
    if q not in stats:
        return None
    st = stats[q]

    # frequency detector until lock, no block qualifies meanwhile
    if not loop["locked"]:
        st["qualified"] = False
        return fd_step(rx, stats, conf, qual, loop, m, design, q, st)

    st["qualified"] = qualify(symbols, conf, qual, q, st)
    if design.loop == "fdonly":
        return fd_step(rx, stats, conf, qual, loop, m, design, q, st)
    if not st["qualified"]:
        return None

    # phase loop against the sums at the reference lags
    if loop["ref_block"] is None:
        loop["ref_block"] = q
        loop["lags"] = st["strong"]
        loop["q"] = st["cir"][loop["lags"]].copy()
        return None
    w = st["cir"][loop["lags"]]
    e = angle(np.sum(w * np.conj(loop["q"])))
    n = loop["n"]
    g = 3 if n < 4 else (4 if n < 12 else 5)
    loop["inc"] += e * INC_TURN / 2 ** g
    if 12 <= n < 75:
        loop["q"] = loop["q"] + w
    loop["n"] += 1
    if loop["n"] in (8, 16):
        loop[f"residual_{loop['n']}"] = CARRIER_RATIO * rx.pkt.eps * 2 ** 24 - loop["inc"]
    return loop["inc"], e / 2


def fd_step(rx, stats, conf, qual, loop, m, design, q, st):
    prev = stats.get(q - 1)
    if prev is None or q - 1 < conf["block"] + 3:
        return None
    lags = prev["strong"]
    u = prev["cir"][lags]
    w = st["cir"][lags]

    # its own test: the preamble at the confirmed lag in both blocks, and amplitudes within one scaling step
    window = (conf["lag"] + np.arange(-FD_LAG_TOL, FD_LAG_TOL + 1)) % N
    present = all(np.max(blk["power"][window]) > CONF_FACTOR * blk["mean"] for blk in (prev, st))
    balanced = abs(scale_shift(u, rx.pkt) - scale_shift(w, rx.pkt)) <= 1
    st["fd_ok"] = present and balanced
    if not st["fd_ok"]:
        return None

    # the pair was folded at the mean of its two increments
    e = angle(np.sum(w * np.conj(u)))
    measured = (rx.inc[q - 1] + rx.inc[q]) / 2 + e * INC_TURN
    gear = design.fd_gears[min(loop["fd"], len(design.fd_gears) - 1)]
    loop["fd"] += 1
    loop["inc"] += (measured - loop["inc"]) * gear
    if not loop["locked"] and loop["fd"] >= design.fd_lock:
        loop["residual_lock"] = CARRIER_RATIO * rx.pkt.eps * 2 ** 24 - loop["inc"]
        loop["locked"] = True
        loop["lock_block"] = m
        qual["ref"] = None
        qual["restart"] = m * BLOCK
    return loop["inc"], 0.0


def qualify(symbols, conf, qual, q, st):
    lo = q * BLOCK + conf["lag"]
    own = [s[1] for s in symbols if lo <= s[0] < lo + BLOCK]
    if q * BLOCK < qual["restart"] or len(own) != 8:
        return False
    total = np.sum(own)
    if qual["ref"] is None:
        qual["ref"] = total
        qual["mean"] = (total * np.conj(total)).real
        return True
    v = (total * np.conj(qual["ref"])).real
    if 2 * v >= qual["mean"]:
        qual["mean"] += (v - qual["mean"]) / 8
        return True
    return False


def sts_stage(rx, pkt, match, conf, pre_cir, design, seed):
    rmarker = match["symbol"] + N
    # the preamble CIR places the window, or the confirmed lag without one
    if pre_cir is not None:
        pre_lag = pre_first_path(pre_cir)
    else:
        pre_lag = conf["lag"]
    delta_r = rx.delta(rmarker)
    true_lag = pkt.start + pkt.delays[0] + delta_r
    t0 = WIN_PRE + circular(true_lag - pre_lag)
    k = np.arange(STS_PULSES)
    labels = rmarker + STS_OFFSET + 16 * k + t0
    # no command follows the match, so increment and drift rate hold through the STS
    inc = rx.inc[int(rmarker // BLOCK)]
    drift = rx.drift_sum(rmarker) + (labels - rmarker) * inc / 2 ** 24 / CARRIER_RATIO
    slips = {"sample": np.floor(drift + 0.5)}
    # from the match on, a step waits until the residual reaches a whole sample
    held = rx.slip(rmarker)
    hold = np.empty_like(drift)
    for i, value in enumerate(drift):
        if value - held >= 1.0:
            held += 1
        elif value - held < -1.0:
            held -= 1
        hold[i] = held
    slips["hysteresis"] = hold
    true_shift = {key: -pkt.eps * (labels - rmarker) + value - rx.slip(rmarker) for key, value in slips.items()}
    est_shift = {key: (value - drift) - (rx.slip(rmarker) - rx.drift_sum(rmarker)) for key, value in slips.items()}
    omega = CARRIER_RATIO * pkt.eps - inc / 2 ** 24
    theta = rx.theta(rmarker) + omega * (labels - rmarker)
    polarity = np.random.default_rng([seed, 0xC3]).choice([-1.0, 1.0], size=STS_PULSES)
    noise_rng = np.random.default_rng([seed, 0x77])
    length = 16 * STS_PULSES + 256 + 256
    noise = math.sqrt(pkt.noise / 2) * (noise_rng.standard_normal(length) + 1j * noise_rng.standard_normal(length))

    # channel response on a grid of 1/64 sample, so a pulse takes the nearest row
    span = np.arange(-40, 220)
    pos0 = int(np.floor(t0))
    fine = (np.arange(-128, 193) / 64.0)[:, None]
    rel = pkt.delays - pkt.delays[0]
    table = np.array([np.sum(chan.pulse_shape((span[:, None] - (t0 - pos0 + f + rel[None, :])) / 2.0) * pkt.gains,
                             axis=1) for f in fine[:, 0]])
    taps = np.arange(256)[None, :]

    def stream(shift, phase):
        row = np.clip(np.round(shift * 64).astype(int) + 128, 0, len(table) - 1)
        values = table[row] * (polarity * np.exp(2j * np.pi * phase))[:, None]
        idx = (16 * k + pos0)[:, None] + span[None, :]
        keep = (idx >= 0) & (idx < length)
        x = np.bincount(idx[keep], weights=values[keep].real, minlength=length) \
            + 1j * np.bincount(idx[keep], weights=values[keep].imag, minlength=length)
        return x + noise

    # the stream read at a fraction of a sample per pulse, by a Lagrange interpolator
    def read(x, frac=None, order=0):
        base = 16 * k[:, None] + taps + 2
        if frac is None:
            return polarity @ x[base]
        whole = np.floor(frac).astype(int)
        f = (frac - whole)[:, None]
        points = np.arange(-(order // 2), order - order // 2 + 1) if order else np.array([0])
        total = 0
        for j in points:
            weight = np.ones_like(f)
            for other in points:
                if other != j:
                    weight = weight * (f - other) / (j - other)
            total = total + weight * x[base + whole[:, None] + j]
        return np.sum(polarity[:, None] * total, axis=0)

    def error(c, correction):
        power = np.abs(c) ** 2 * acc_fp_study.NOISE_MEAN / (STS_PULSES * pkt.noise)
        codes = acc_ref.pack(np.floor(power))[None, :]
        fp = acc_fp_study.first_path(codes, FP_FACTOR, 1, True, True)[0]
        if np.isnan(fp):
            return None
        return (fp + 2 - correction - t0) * acc_ref.TAP_NS

    # every aligner on the same packet and noise, the design's own and the references of the miss causes
    wanted = set(STUDY_VARIANTS if STUDY else ()) | {design.aligner, "ideal", "no_freq"}
    errors = {}
    x = stream(true_shift["sample"], theta)
    orders = {"linear": 1, "cubic": 3, "quintic": 5}
    for key in sorted(wanted):
        if key == "sample":
            errors[key] = error(read(x), float(np.mean(est_shift["sample"])))
        elif key in orders:
            errors[key] = error(read(x, est_shift["sample"], orders[key]), 0.0)
        elif key == "hysteresis":
            errors[key] = error(read(stream(true_shift[key], theta)), float(np.mean(est_shift[key])))
        elif key == "ideal":
            errors[key] = error(read(stream(true_shift["sample"] - est_shift["sample"], theta)), 0.0)
        elif key == "no_freq":
            errors[key] = error(read(stream(true_shift["sample"], np.full(STS_PULSES, theta[0]))),
                                float(np.mean(est_shift["sample"])))
    out = {"t0": t0, "slips": int(slips["sample"][-1] - slips["sample"][0]), "errors": errors}
    out["error"] = errors[design.aligner]
    out["no_slip"] = errors["ideal"]
    out["no_freq"] = errors["no_freq"]
    return out


def classify(res, design):
    log = res["log"]
    if res["conf"] is None and res["match"] is None:
        if log["confirms"] == 0:
            return "no confirmation", ""
        return "sfd timeout", "after %d confirmations" % log["confirms"]
    if res["match"] is None or not res["sfd_right"]:
        kind = "no sfd match" if res["match"] is None else "sfd wrong symbol"
        est = res["conf"].get("est_residual") if res["conf"] else None
        if est is not None and abs(est) >= 0.5:
            cause = "wrong alias"
        elif abs(res["residual"]) >= 0.0625:
            cause = "loop not locked"
        elif res["match"] is not None and res["match"]["index"] < PSR:
            cause = "match in preamble"
        else:
            cause = "sfd missed"
        return kind, cause
    sts = res["sts"]
    err = sts["error"]
    if err is not None and abs(err) <= 0.3:
        return "hit", ""
    if err is None:
        kind = "no first path"
    elif abs(err) > 1.0:
        kind = "beyond 1 ns"
    else:
        kind = "0.3 to 1 ns"
    cause = "noise"
    if "no_slip" in sts and sts["no_slip"] is not None and abs(sts["no_slip"]) <= 0.3:
        cause = "aligner slip" if design.aligner in ("sample", "hysteresis") else "interpolation"
    elif "no_freq" in sts and sts["no_freq"] is not None and abs(sts["no_freq"]) <= 0.3:
        cause = "residual frequency"
    elif abs(res["residual"]) > 0.125:
        cause = "residual frequency"
    if sts["t0"] < 4 or sts["t0"] > 250:
        cause = "window placement"
    return kind, cause


def work(task):
    seed, ppm, design = task
    return run_packet(seed, ppm, design)


DESIGNS = {
    "current": CURRENT,
    "proposed": Design("proposed", loop="fd", fd_gears=(0.5, 0.5, 0.5, 0.25, 0.25, 0.25), aligner="linear"),
}


def main():
    parser = argparse.ArgumentParser(description="block-level floating-point model of acquisition under offset")
    parser.add_argument("--design", default="current", choices=sorted(DESIGNS))
    parser.add_argument("--seed", type=int, default=960000)
    parser.add_argument("--count", type=int, default=200)
    parser.add_argument("--ppm-max", type=float, default=40.0)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--verbose", action="store_true")
    parser.add_argument("--study", action="store_true", help="run every aligner on every packet")
    parser.add_argument("--fp-below-max", type=float, default=None,
                        help="largest first path below the strongest, in dB, for the weakest preamble")
    args = parser.parse_args()

    global STUDY
    STUDY = args.study
    design = DESIGNS[args.design]
    if args.fp_below_max is not None:
        acc_chan.RANGING["fp_below_db_max"] = args.fp_below_max
    tasks = []
    for k in range(args.count):
        seed = args.seed + k
        ppm = float(np.random.default_rng([seed, 0x3D]).uniform(-args.ppm_max, args.ppm_max))
        tasks.append((seed, ppm, design))
    with multiprocessing.Pool(args.jobs) as pool:
        results = pool.map(work, tasks, chunksize=2)

    classes = Counter()
    for res in results:
        kind, cause = classify(res, design)
        classes[(kind, cause if kind != "hit" else "")] += 1
        if kind != "hit" and args.verbose:
            print(f"miss seed {res['seed']} {res['ppm']:+6.2f} ppm: {kind} ({cause})")
    matched = [res for res in results if res["match"] is not None and res.get("sfd_right")]
    freq_ok = sum(1 for res in matched if abs(res["freq_err_lsb"]) <= 16)
    confirm_blocks = sorted(res["log"]["confirm_block"] for res in results if res["log"]["confirm_block"] is not None)
    unconfirmed = args.count - len(confirm_blocks)
    late = sum(1 for block in confirm_blocks if block > 2 * (BIN_COUNT + 1))
    variants = Counter()
    for res in matched:
        for key, value in res["sts"]["errors"].items():
            variants[key] += value is not None and abs(value) <= 0.3
    hits = classes[("hit", "")]
    print(f"design {design.name}, seeds {args.seed} to {args.seed + args.count - 1}, "
          f"offsets within {args.ppm_max:g} ppm, {args.count} packets")
    print(f"within 0.3 ns: {hits} ({100.0 * hits / args.count:.2f}%)")
    print(f"confirmed: {len(confirm_blocks)}, after the first sweep {late}, never {unconfirmed}, "
          f"95th percentile block {confirm_blocks[int(0.95 * (len(confirm_blocks) - 1))] if confirm_blocks else '-'}")
    print(f"frequency within 16 LSB at the match: {freq_ok} of {len(matched)}")
    for key in ("residual_lock", "residual_8", "residual_16"):
        values = np.array([res["loop"][key] for res in results if key in res["loop"]])
        if len(values):
            print(f"{key}: {len(values)} packets, within 16 LSB {np.sum(np.abs(values) <= 16)}, "
                  f"rms {np.sqrt(np.mean(values ** 2)):.1f} LSB")
    print("STS stage on the same packets and noise, within 0.3 ns of", len(matched), "with the right SFD: " +
          ", ".join(f"{key} {value}" for key, value in sorted(variants.items())))
    for (kind, cause), count in sorted(classes.items(), key=lambda item: -item[1]):
        if kind == "hit":
            continue
        print(f"  {kind:18s} {cause:22s} {count:5d} ({100.0 * count / args.count:.2f}%)")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

CHIP_RATE = 499.2e6
SAMPLE_NS = 1e9 / (2 * CHIP_RATE)
CARRIER_HZ = 7987.2e6
SEG_UNIT = 512
PULSE_SPACING = 8
CODE_MAX = 128
SFD_MAX = 64

# pulse shape
PULSE_ROLLOFF = 0.8
PULSE_HALF_CHIPS = 8
PULSE_REACH = 2 * PULSE_HALF_CHIPS + 2
PULSE_BLOCK = 2048

FIXTURE_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "fixtures")

ADC_MAX = 127
ADC_MIN = -128

REG_IRQ_EN = 0x014
REG_ACQ_CFG = 0x044
REG_NCO_START = 0x048
REG_BIN_STEP = 0x04C
REG_PRE_CFG = 0x040
REG_SFD_CFG = 0x050
REG_STS_CFG = 0x054
REG_STS_GAP = 0x058
REG_STS_OFFSET = 0x05C
REG_FE_CFG = 0x060
REG_FP_CFG = 0x064
REG_FP_CONS = 0x068
REG_RX_TIMEOUT = 0x06C
REG_NBI_CFG = 0x070
REG_SFD_LOSS = 0x074
REG_FP_EDGE = 0x078
REG_PRE_CODE0 = 0x080
REG_SFD_PAT0 = 0x0A0

# RES_FREQ accuracy and the preamble it needs, with and without the sweep
FREQ_TOL = 16
FREQ_PSR_SWEEP = 328
FREQ_PSR_CENTRED = 184

# DONE and every event that ends a packet without a result
IRQ_PACKET_END = 0x1EB

TERN_BITS = {0: 0b00, 1: 0b01, -1: 0b11}

DEFAULTS = {
    "seed": 1,
    "code_len": 31,
    "spread": 4,
    "psr": 64,
    "sfd_len": 8,
    "seg_count": 1,
    "seg_len": 16,
    "gap": 0,
    "sts_offset": 0,
    "win_pre": 32,
    "code_zeros": 0,
    "channel": "los",
    "paths": 12,
    "fp_below_db_max": 12.0,
    "fp_sep_ns": 3.0,
    "delay_spread_ns": 15.0,
    "peak_delay_ns_min": 0.0,
    "peak_delay_ns_max": 30.0,
    "snr_db": 10.0,
    "ppm": 0.0,
    "start_chips_min": 200,
    "start_chips_max": 1200,
    "tail_chips": 4096,
    "adc_rms": 24.0,
    "adc_peak": 96.0,
    "gain_code": 32,
    "gain_pre": 0,
    "gain_steps": "",
    "dc_i": 0.0,
    "dc_q": 0.0,
    "early_db": 3.0,
    "early_sts_only": 0,
    "rx_margin_chips": 8192,
    "sfd_thr": 0x80,
    "sfd_timeout": 256,
    "decoy_psr": 0,
    "decoy_gap_chips": 0,
    "noise_only": 0,
    "sts_absent": 0,
    "sts_nokey": 0,
    "sat_bursts": 1,
    "sat_len": 64,
    "sat_db": 10.0,
    "code_table": "",
    "code_file": "",
    "sfd_table": "",
    "pulse_rolloff": PULSE_ROLLOFF,
}

# written only when a case sets one of their fields
OPTIONAL_REGS = {
    REG_ACQ_CFG: [("det_factor", 0, 0x80), ("lag_tol", 8, 2), ("bin_count", 12, 0), ("conf_factor", 16, 0x80)],
    REG_NCO_START: [("nco_start", 0, 0)],
    REG_BIN_STEP: [("bin_step", 0, 0)],
    REG_FE_CFG: [("dc_shift", 0, 10), ("blank_hold", 8, 4), ("drift_ratio", 16, 0x2000)],
    REG_FP_CFG: [("noise_factor", 0, 0xB0), ("peak_frac", 8, 0x04), ("quantile", 16, 32), ("run_len", 24, 1)],
    REG_FP_CONS: [("cons_taps", 0, 8), ("cons_pow", 8, 0x40), ("rel_frac", 16, 0x80), ("cons_pre", 24, 0x80)],
    REG_NBI_CFG: [("nbi_en", 0, 1), ("nbi_thr", 8, 96), ("nbi_mu", 16, 1)],
    REG_SFD_LOSS: [("loss_frac", 0, 0x60), ("loss_count", 8, 8), ("ref_shift", 16, 2)],
    REG_FP_EDGE: [("edge_curv", 0, 223)],
}


def read_case(path):
    case = dict(DEFAULTS)
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            key, value = line.split(None, 1)
            value = value.strip()
            if isinstance(DEFAULTS.get(key), str):
                case[key] = value
                continue
            try:
                case[key] = int(value, 0)
            except ValueError:
                try:
                    case[key] = float(value)
                except ValueError:
                    case[key] = value
    case["name"] = os.path.splitext(os.path.basename(path))[0]
    return case


def sts_pulse_count(case):
    return case["seg_count"] * SEG_UNIT * case["seg_len"] // PULSE_SPACING


def freq_increment(ppm):
    return ppm * 1e-6 * CARRIER_HZ / (2 * CHIP_RATE) * 2 ** 24


def streams(seed):
    children = np.random.SeedSequence(seed).spawn(10)
    names = ["code", "sfd", "channel", "noise", "polarity", "start", "interferer", "burst", "early", "nokey"]
    return {name: np.random.default_rng(child) for name, child in zip(names, children)}


# preamble code

def lfsr_sequence(degree, taps, state):
    length = (1 << degree) - 1
    out = np.empty(length, dtype=np.int8)
    for i in range(length):
        out[i] = state & 1
        feedback = 0
        for tap in taps:
            feedback ^= (state >> (degree - tap)) & 1
        state = (state >> 1) | (feedback << (degree - 1))
    return out


def full_period_taps(degree):
    found = []
    length = (1 << degree) - 1
    for mask in range(1 << (degree - 1)):
        taps = [degree] + [t for t in range(1, degree) if (mask >> (t - 1)) & 1]
        seq = lfsr_sequence(degree, taps, 1)
        if seq.sum() != (length + 1) // 2:
            continue
        states = set()
        state = 1
        ok = True
        for _ in range(length):
            if state in states:
                ok = False
                break
            states.add(state)
            feedback = 0
            for tap in taps:
                feedback ^= (state >> (degree - tap)) & 1
            state = (state >> 1) | (feedback << (degree - 1))
        if ok and state == 1:
            found.append(taps)
    return found


def periodic_sidelobe(code):
    spectrum = np.fft.fft(code)
    acf = np.real(np.fft.ifft(spectrum * np.conj(spectrum)))
    return np.max(np.abs(acf[1:])) / acf[0]


def make_code(length, zeros, rng):
    degree = int(round(np.log2(length + 1)))
    if (1 << degree) - 1 == length:
        options = full_period_taps(degree)
        taps = options[rng.integers(len(options))]
        state = int(rng.integers(1, 1 << degree))
        code = 1 - 2 * lfsr_sequence(degree, taps, state).astype(np.int64)
    else:
        best = None
        for _ in range(200):
            trial = rng.choice([-1, 1], size=length)
            score = periodic_sidelobe(trial)
            if best is None or score < best[0]:
                best = (score, trial)
        code = best[1].astype(np.int64)
    if zeros:
        code[rng.choice(length, size=zeros, replace=False)] = 0
    return code


# tables drawn by the testbench, one character per element
def parse_table(text):
    return np.array([{"+": 1, "-": -1, "0": 0}[c] for c in text], dtype=np.int64)


# a code from a standard, kept in the fixtures with its citation in comments
def read_code_file(name, length):
    with open(os.path.join(FIXTURE_DIR, name)) as handle:
        text = "".join(line.split("#", 1)[0].strip() for line in handle)
    code = parse_table(text)
    if len(code) != length:
        raise ValueError(f"{name} holds {len(code)} elements, code_len is {length}")
    return code


# every window but the aligned one, against a lead of ones and a trail of zeros
def sfd_sidelobe(pattern, lead=64, trail=64):
    length = len(pattern)
    stream = np.concatenate([np.ones(lead), pattern, np.zeros(trail)])
    windows = np.lib.stride_tricks.sliding_window_view(stream, length)
    magnitude = np.abs(windows).sum(axis=1)
    keep = magnitude != 0
    keep[lead] = False
    if not np.any(keep):
        return 0.0
    return max(0.0, float(np.max((windows[keep] @ pattern) / magnitude[keep])))


def make_sfd(length, rng, tries=400):
    best = None
    zeros = length // 4
    for _ in range(tries):
        trial = rng.choice([-1, 1], size=length)
        if zeros:
            trial[rng.choice(length, size=zeros, replace=False)] = 0
        if trial[-1] == 0:
            continue
        score = sfd_sidelobe(trial)
        if best is None or score < best[0]:
            best = (score, trial)
    return best[1].astype(np.int64), best[0]


# transmitted pulses

def packet_pulses(case, code, sfd, polarity, start_chip):
    length = case["code_len"]
    spread = case["spread"]
    symbol = length * spread
    chips = []
    amps = []
    element_chips = np.arange(length) * spread
    nonzero = code != 0

    for index in range(case["psr"]):
        chips.append(start_chip + index * symbol + element_chips[nonzero])
        amps.append(code[nonzero].astype(float))

    sfd_start = start_chip + case["psr"] * symbol
    for index, value in enumerate(sfd):
        if value == 0:
            continue
        chips.append(sfd_start + index * symbol + element_chips[nonzero])
        amps.append(value * code[nonzero].astype(float))

    rmarker = sfd_start + len(sfd) * symbol
    first_sts = rmarker + case["sts_offset"]
    seg_chips = SEG_UNIT * case["seg_len"]
    pulses = seg_chips // PULSE_SPACING
    for segment in range(0 if case["sts_absent"] else case["seg_count"]):
        base = first_sts + segment * (seg_chips + case["gap"])
        bits = polarity[segment * pulses:(segment + 1) * pulses]
        chips.append(base + PULSE_SPACING * np.arange(pulses))
        amps.append(np.where(bits, 1.0, -1.0))

    last_chip = first_sts + (case["seg_count"] - 1) * (seg_chips + case["gap"]) + seg_chips - 1
    return np.concatenate(chips), np.concatenate(amps), rmarker, last_chip


# channel

def pulse_shape(t_chips, rolloff=PULSE_ROLLOFF):
    t = np.asarray(t_chips, dtype=float)
    beta = rolloff
    denom = 1.0 - (2.0 * beta * t) ** 2
    singular = np.abs(denom) < 1e-9
    safe = np.where(singular, 1.0, denom)
    value = np.sinc(t) * np.cos(np.pi * beta * t) / safe
    value = np.where(singular, np.pi / 4 * np.sinc(1.0 / (2.0 * beta)), value)
    return np.where(np.abs(t) <= PULSE_HALF_CHIPS, value, 0.0)


def make_paths(case, rng):
    first_delay = rng.uniform(0.0, 2.0)
    if case["channel"] == "los":
        return np.array([first_delay]), np.array([np.exp(2j * np.pi * rng.uniform())])

    sep = case["fp_sep_ns"] / SAMPLE_NS
    low = max(sep, case["peak_delay_ns_min"] / SAMPLE_NS)
    peak_offset = rng.uniform(low, max(low, case["peak_delay_ns_max"] / SAMPLE_NS))
    below_db = rng.uniform(0.0, case["fp_below_db_max"])
    gamma = case["delay_spread_ns"] / SAMPLE_NS

    delays = [0.0, peak_offset]
    powers = [10 ** (-below_db / 10), 1.0]
    count = max(2, case["paths"])
    for _ in range(count - 2):
        delay = rng.uniform(sep, peak_offset + 4 * gamma)
        if delay < peak_offset:
            level = powers[0] * rng.uniform(0.1, 1.0)
        else:
            level = np.exp(-(delay - peak_offset) / gamma) * rng.exponential(0.5)
        delays.append(delay)
        powers.append(min(level, 0.7))

    delays = np.array(delays) + first_delay
    phases = np.exp(2j * np.pi * rng.uniform(size=len(delays)))
    return delays, np.sqrt(np.array(powers)) * phases


def response(offsets_samples, delays, gains, rolloff=PULSE_ROLLOFF):
    t = np.asarray(offsets_samples, dtype=float)[..., None] - delays
    return np.sum(pulse_shape(t / 2.0, rolloff) * gains, axis=-1)


# pulses in blocks, each with the receiver sample nearest to every pulse
def pulse_blocks(pulse_chips, pulse_amps, ratio):
    for lo in range(0, len(pulse_chips), PULSE_BLOCK):
        chips = pulse_chips[lo:lo + PULSE_BLOCK]
        yield chips, pulse_amps[lo:lo + PULSE_BLOCK], np.round(2 * chips / ratio).astype(np.int64)


# out starts at sample base of the record, and values outside the record are dropped
def add_samples(out, index, value, samples, base=0):
    keep = (index >= 0) & (index < samples)
    flat = index[keep] - base
    out += np.bincount(flat, weights=value[keep].real, minlength=len(out))
    out += 1j * np.bincount(flat, weights=value[keep].imag, minlength=len(out))


def carrier(ppm, samples):
    return np.exp(2j * np.pi * ppm * 1e-6 * CARRIER_HZ * np.arange(samples) * SAMPLE_NS * 1e-9)


def receive(case, pulse_chips, pulse_amps, delays, gains, total_chips):
    samples = 2 * total_chips
    ratio = 1.0 + case["ppm"] * 1e-6
    span = np.arange(-PULSE_REACH, int(np.ceil(delays.max())) + PULSE_REACH + 1)
    out = np.zeros(samples, dtype=complex)

    if case["ppm"] == 0:
        train = np.zeros(samples, dtype=complex)
        np.add.at(train, 2 * pulse_chips, pulse_amps)
        kernel = response(span, delays, gains, case["pulse_rolloff"])
        full = np.convolve(train, kernel)
        shift = -span[0]
        out[:] = full[shift:shift + samples]
        return out

    # receiver sample m sits at transmitter time m/2 * ratio chips
    for chips, amps, centre in pulse_blocks(pulse_chips, pulse_amps, ratio):
        index = centre[:, None] + span[None, :]
        offset = index * ratio - 2 * chips[:, None]
        value = amps[:, None] * response(offset, delays, gains, case["pulse_rolloff"])
        add_samples(out, index, value, samples)

    # Bound to a name, so that numpy does not reuse the temporary and swap
    # the operands, which changes the rounding of the complex product.
    rotation = carrier(case["ppm"], samples)
    return out * rotation


def quantise(signal, scale):
    scaled = signal * scale
    re = np.round(scaled.real)
    im = np.round(scaled.imag)
    clipped = (re > ADC_MAX) | (re < ADC_MIN) | (im > ADC_MAX) | (im < ADC_MIN)
    re = np.clip(re, ADC_MIN, ADC_MAX).astype(np.int64)
    im = np.clip(im, ADC_MIN, ADC_MAX).astype(np.int64)
    return re, im, clipped


def segment_list(value, count):
    if value in (None, ""):
        return []
    if isinstance(value, (int, float)):
        return [int(value)]
    if value == "all":
        return list(range(count))
    return [int(item) for item in str(value).split(",") if item.strip()]


def saturation_bursts(case, first_sts, first_delay, ratio, rng):
    seg_chips = SEG_UNIT * case["seg_len"]
    length = case["sat_len"]
    starts = []
    for segment in segment_list(case.get("sat_segments"), case["seg_count"]):
        if not 0 <= segment < case["seg_count"]:
            raise ValueError(f"sat_segments names segment {segment} of a {case['seg_count']}-segment packet")
        base = first_sts + segment * (seg_chips + case["gap"])
        lo = int(np.ceil((2 * base + first_delay) / ratio))
        hi = int(np.floor((2 * (base + seg_chips) + first_delay) / ratio)) - length
        starts.extend(sorted(int(v) for v in rng.integers(lo, hi + 1, size=case["sat_bursts"])))
    return starts


# register image

def pack_tern(values, words):
    out = []
    for word in range(words):
        data = 0
        for j in range(16):
            index = 16 * word + j
            if index < len(values):
                data |= TERN_BITS[int(values[index])] << (2 * j)
        out.append(data)
    return out


def register_writes(case, code, sfd, rx_timeout):
    writes = [(REG_IRQ_EN, IRQ_PACKET_END)]
    writes.append((REG_PRE_CFG, case["code_len"] | (case["spread"] << 8)))
    for word, data in enumerate(pack_tern(code, CODE_MAX // 16)):
        writes.append((REG_PRE_CODE0 + 4 * word, data))
    writes.append((REG_SFD_CFG, case["sfd_len"] | (case["sfd_thr"] << 8) | (case["sfd_timeout"] << 16)))
    for word, data in enumerate(pack_tern(sfd, SFD_MAX // 16)):
        writes.append((REG_SFD_PAT0 + 4 * word, data))
    writes.append((REG_STS_CFG, (case["seg_count"] - 1) | (case["seg_len"] << 8) | (case["win_pre"] << 24)))
    writes.append((REG_STS_GAP, case["gap"]))
    writes.append((REG_STS_OFFSET, case["sts_offset"]))
    writes.append((REG_RX_TIMEOUT, rx_timeout))

    for addr, fields in OPTIONAL_REGS.items():
        if not any(name in case for name, _, _ in fields):
            continue
        data = 0
        for name, shift, reset in fields:
            data |= (int(case.get(name, reset)) & 0xFFFFFF) << shift
        writes.append((addr, data & 0xFFFFFFFF))
    return writes


def generate(case, seed=None):
    if seed is not None:
        case = dict(case, seed=seed)
    rng = streams(case["seed"])

    if case["code_file"]:
        code = read_code_file(case["code_file"], case["code_len"])
    elif case["code_table"]:
        code = parse_table(case["code_table"])
    else:
        code = make_code(case["code_len"], case["code_zeros"], rng["code"])
    if case["sfd_table"]:
        sfd = parse_table(case["sfd_table"])
        sfd_score = sfd_sidelobe(sfd)
    else:
        sfd, sfd_score = make_sfd(case["sfd_len"], rng["sfd"])
    polarity = rng["polarity"].integers(0, 2, size=sts_pulse_count(case))
    sent = rng["nokey"].integers(0, 2, size=len(polarity)) if case["sts_nokey"] else polarity
    start_chip = int(rng["start"].integers(case["start_chips_min"], case["start_chips_max"] + 1))
    delays, gains = make_paths(case, rng["channel"])

    # blocks hold whole symbols, so the peak lag is the strongest arrival modulo the symbol
    if "peak_lag" in case:
        n = 2 * case["code_len"] * case["spread"]
        strongest = delays[int(np.argmax(np.abs(gains)))]
        shift = (case["peak_lag"] - int(round(strongest)) - 2 * start_chip) % n
        start_chip += shift // 2

    # a preamble without SFD ahead of the packet, for a false detection
    decoy_chips = np.zeros(0, dtype=np.int64)
    decoy_amps = np.zeros(0)
    if case["decoy_psr"] > 0:
        symbol = case["code_len"] * case["spread"]
        elements = np.arange(case["code_len"])[code != 0] * case["spread"]
        decoy_chips = np.concatenate([start_chip + k * symbol + elements for k in range(case["decoy_psr"])])
        decoy_amps = np.tile(code[code != 0].astype(float), case["decoy_psr"])
        start_chip += case["decoy_psr"] * symbol + case["decoy_gap_chips"]

    chips, amps, rmarker, last_chip = packet_pulses(case, code, sfd, sent, start_chip)
    chips = np.concatenate([decoy_chips, chips])
    amps = np.concatenate([decoy_amps, amps])
    total_chips = last_chip + 1 + case["tail_chips"]
    clean = receive(case, chips, amps, delays, gains, total_chips)

    if "early_ns" not in case and ("early_sts_db" in case or case["early_sts_only"]):
        raise ValueError("early_sts_db and early_sts_only need early_ns")

    # Energy ahead of the first path that repeats the preamble and SFD but not
    # the STS, or with early_sts_only sends the STS pulses alone. It is
    # computed 64 samples late and moved back, because the channel kernel
    # spans non-negative delays only.
    if "early_ns" in case:
        pulses = sts_pulse_count(case)
        fake = amps.copy()
        fake[-pulses:] = rng["early"].choice([-1.0, 1.0], size=pulses)
        if "early_sts_db" in case:
            fake[-pulses:] *= 10 ** (case["early_sts_db"] / 20)
        gain = np.max(np.abs(gains)) * 10 ** (-case["early_db"] / 20) * np.exp(2j * np.pi * rng["early"].uniform())
        lead = 64
        delay = delays[0] - case["early_ns"] / SAMPLE_NS + lead
        sent_chips = chips
        if case["early_sts_only"]:
            sent_chips, fake = chips[-pulses:], fake[-pulses:]
        early = receive(case, sent_chips, fake, np.array([delay]), np.array([gain]), total_chips)
        clean[:-lead] += early[lead:]

    # noise from the preamble power
    symbol = case["code_len"] * case["spread"]
    pre_lo = 2 * start_chip
    pre_hi = 2 * (start_chip + case["psr"] * symbol)
    signal_power = np.mean(np.abs(clean[pre_lo:pre_hi]) ** 2)
    noise_power = signal_power / 10 ** (case["snr_db"] / 10)

    # a first-path SNR after STS correlation overrides the sample SNR
    total_pulses = sts_pulse_count(case)
    fp_power = np.max(np.abs(response(np.round(delays[0]) + np.arange(-1, 2), delays, gains, case["pulse_rolloff"])) ** 2)
    if "fp_snr_db" in case:
        noise_power = total_pulses * fp_power / 10 ** (case["fp_snr_db"] / 10)

    # ADC levels given outright, as the pulse peak of the strongest genuine path and the noise per component
    if "noise_lsb" in case and "pulse_peak_lsb" not in case:
        raise ValueError("noise_lsb needs pulse_peak_lsb")
    if "noise_lsb" in case:
        noise_power = 2 * (case["noise_lsb"] * np.max(np.abs(gains)) / case["pulse_peak_lsb"]) ** 2
    fp_snr_post = 10 * np.log10(total_pulses * fp_power / noise_power)
    noise = np.sqrt(noise_power / 2) * (rng["noise"].standard_normal(len(clean)) + 1j * rng["noise"].standard_normal(len(clean)))

    # The packet is laid out and its noise drawn as usual, then the signal is
    # left out, so a noise-only case keeps the timing and receive window of
    # the same case with a packet.
    if case["noise_only"]:
        clean = np.zeros_like(clean)

    # continuous-wave interferer, switched on at cw_start_chip from the rmarker
    tone_power = 0.0
    tone_start = 0
    if "cw_db" in case and "cw_sig_db" in case:
        raise ValueError("cw_db and cw_sig_db both set")
    if "cw_db" in case or "cw_sig_db" in case:
        if "cw_db" in case:
            tone_power = noise_power * 10 ** (case["cw_db"] / 10)
        else:
            tone_power = signal_power * 10 ** (case["cw_sig_db"] / 10)
        step = 2 * np.pi * case.get("cw_freq_mhz", 0.0) * 1e6 * SAMPLE_NS * 1e-9
        phase = 2 * np.pi * rng["interferer"].uniform()
        if "cw_start_chip" in case:
            tone_start = max(0, 2 * (rmarker + case["cw_start_chip"]))
        tone = np.sqrt(tone_power) * np.exp(1j * (step * np.arange(len(clean)) + phase))
        tone[:tone_start] = 0
        clean = clean + tone

    # The gain is set on the preamble and held from confirmation, so an
    # interferer that starts after the preamble is not in the gain target.
    # With gain_pre the peak limit sees the preamble alone too, so energy that
    # begins with the STS meets the held gain and can clip.
    seen_power = tone_power if tone_start <= 2 * start_chip else 0.0
    in_gain = clean[:tone_start] if tone_start > 2 * start_chip else clean
    if case["gain_pre"]:
        in_gain = in_gain[:pre_hi]
    peak = max(np.max(np.abs(in_gain.real)), np.max(np.abs(in_gain.imag)))
    seen_signal = 0.0 if case["noise_only"] else signal_power
    scale = case["adc_rms"] / np.sqrt((seen_signal + noise_power + seen_power) / 2)
    if peak > 0:
        scale = min(scale, case["adc_peak"] / peak)
    if "pulse_peak_lsb" in case:
        scale = case["pulse_peak_lsb"] / np.max(np.abs(gains))

    # saturating bursts, a constant envelope above full scale that clips every sample
    ratio = 1.0 + case["ppm"] * 1e-6
    first_sts = rmarker + case["sts_offset"]
    burst_starts = saturation_bursts(case, first_sts, delays[0], ratio, rng["burst"])
    burst = np.zeros(len(clean), dtype=complex)
    level = ADC_MAX * 10 ** (case["sat_db"] / 20) / scale
    for start in burst_starts:
        burst[start:start + case["sat_len"]] = level * np.exp(2j * np.pi * rng["burst"].uniform())
    offset = (case["dc_i"] + 1j * case["dc_q"]) / scale
    re, im, clipped = quantise(clean + noise + burst + offset, scale)

    # truth at the rmarker, in samples from sample 0
    strongest = int(np.argmax(np.abs(gains)))
    fp_sample = (2 * rmarker + delays[0]) / ratio
    peak_sample = (2 * rmarker + delays[strongest]) / ratio
    cir_base = int(np.floor(delays[0])) - 16
    taps = np.arange(cir_base, cir_base + 256)
    per_pulse = scale * response(taps, delays, gains, case["pulse_rolloff"])
    nonzero = int(np.count_nonzero(code))

    rx_timeout = (rmarker + case["rx_margin_chips"] + 255) // 256
    truth_extra = {}

    # preamble long enough for the stated frequency accuracy
    if case["psr"] >= FREQ_PSR_SWEEP or (case.get("bin_count", 0) == 0 and case["psr"] >= FREQ_PSR_CENTRED):
        truth_extra["freq_tol"] = FREQ_TOL
    if tone_power:
        truth_extra["cw_db"] = f"{10 * np.log10(tone_power / noise_power):.2f}"
        truth_extra["cw_sig_db"] = f"{10 * np.log10(tone_power / signal_power):.2f}"
        truth_extra["cw_rms"] = f"{np.sqrt(tone_power / 2) * scale:.4f}"
        truth_extra["cw_start_sample"] = tone_start
    if burst_starts:
        truth_extra["sat_burst_samples"] = ",".join(str(v) for v in burst_starts)
    return {
        "case": case,
        "code": code,
        "sfd": sfd,
        "polarity": polarity,
        "re": re.reshape(total_chips, 2),
        "im": im.reshape(total_chips, 2),
        "sat": clipped.reshape(total_chips, 2).any(axis=1),
        "regs": register_writes(case, code, sfd, rx_timeout),
        "truth": {
            "case": case["name"],
            "seed": case["seed"],
            "chips": total_chips,
            "start_chip": start_chip,
            "rmarker_chip": rmarker,
            "last_sts_chip": last_chip,
            "fp_sample": f"{fp_sample:.6f}",
            "peak_sample": f"{peak_sample:.6f}",
            "peak_lag": int(round(2 * start_chip + delays[strongest])) % (2 * symbol),
            "fp_below_peak_db": f"{-20 * np.log10(abs(gains[0]) / abs(gains[strongest])):.3f}",
            "paths": len(delays),
            "path_delay": ",".join(f"{d:.4f}" for d in delays),
            "path_re": ",".join(f"{g.real:.6f}" for g in gains),
            "path_im": ",".join(f"{g.imag:.6f}" for g in gains),
            "snr_db": f"{10 * np.log10(signal_power / noise_power):.2f}",
            "fp_snr_post_db": f"{fp_snr_post:.2f}",
            "ppm": f"{case['ppm']:.3f}",
            "freq_inc": f"{freq_increment(case['ppm']):.2f}",
            "scale": f"{scale:.6f}",
            "noise_rms": f"{np.sqrt(noise_power / 2) * scale:.4f}",
            "sat_chips": int(clipped.reshape(total_chips, 2).any(axis=1).sum()),
            "sfd_sidelobe": f"{sfd_score:.4f}",
            "code_nonzero": nonzero,
            "sts_pulses": total_pulses,
            "cir_base": cir_base,
            "cir_re": ",".join(f"{v:.4f}" for v in per_pulse.real),
            "cir_im": ",".join(f"{v:.4f}" for v in per_pulse.imag),
            "cir_pre_re": ",".join(f"{v:.3f}" for v in nonzero * per_pulse.real),
            "cir_pre_im": ",".join(f"{v:.3f}" for v in nonzero * per_pulse.imag),
            "cir_sts_re": ",".join(f"{v:.1f}" for v in total_pulses * per_pulse.real),
            "cir_sts_im": ",".join(f"{v:.1f}" for v in total_pulses * per_pulse.imag),
            **truth_extra,
        },
    }


def write_stimulus(result, folder):
    os.makedirs(folder, exist_ok=True)
    case = result["case"]

    with open(os.path.join(folder, "regs.txt"), "w") as handle:
        for addr, data in result["regs"]:
            handle.write(f"{addr:03x} {data:08x}\n")

    re = result["re"]
    im = result["im"]
    sat = result["sat"].astype(int)
    gain = np.full(len(sat), case["gain_code"], dtype=np.int64)
    for step in filter(None, case["gain_steps"].split(",")):
        chip, code = (int(value) for value in step.split(":"))
        gain[max(0, result["truth"]["rmarker_chip"] + chip):] = code
    lines = [f"{re[c, 0]} {im[c, 0]} {re[c, 1]} {im[c, 1]} {sat[c]} {gain[c]}\n" for c in range(len(sat))]
    with open(os.path.join(folder, "adc.txt"), "w") as handle:
        handle.writelines(lines)

    bits = result["polarity"]
    with open(os.path.join(folder, "sts.txt"), "w") as handle:
        beats = len(bits) // 32
        for beat in range(beats):
            word = 0
            for j in range(32):
                word |= int(bits[32 * beat + j]) << j
            handle.write(f"{word:08x} {int(beat == beats - 1)}\n")

    with open(os.path.join(folder, "truth.txt"), "w") as handle:
        for key, value in result["truth"].items():
            handle.write(f"{key} {value}\n")


def main(argv=None):
    parser = argparse.ArgumentParser(description="Corridor-UWB channel and stimulus generator")
    parser.add_argument("case", help="test case file")
    parser.add_argument("folder", help="stimulus folder to write")
    parser.add_argument("--seed", type=int, help="override the case seed")
    parser.add_argument("--check", action="store_true", help="correlate the samples against the code")
    args = parser.parse_args(argv)

    result = generate(read_case(args.case), args.seed)
    write_stimulus(result, args.folder)
    if args.check:
        from chan_check import check
        return 0 if check(result) else 1
    return 0


if __name__ == "__main__":
    sys.exit(main())

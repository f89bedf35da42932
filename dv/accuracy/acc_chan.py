import contextlib
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "chan"))
import cuwb_chan as chan  # noqa: E402

SAMPLE_NS = chan.SAMPLE_NS

# post-correlation first-path SNR of every population
FP_SNR_DB = 15.0

# hostile input, on the ranging packets at 3 dB more SNR
HOSTILE_KINDS = ("cw", "sat")
HOSTILE_SNR_STEP_DB = 3.0
CW_SIG_DB = 20.0
CW_FREQ_MHZ_MAX = 200.0
SAT_LEN = 64

# packet and channel of the ranging population
RANGING = {
    "code_len": 127,
    "spread": 4,
    "psr": 64,
    "sfd_len": 8,
    "seg_count": 1,
    "seg_len": 16,
    "gap": 0,
    "sts_offset": 128,
    "win_pre": 32,
    "code_zeros": 0,
    "channel": "multipath",
    "paths": 12,
    "fp_below_db_max": 12.0,
    "fp_sep_ns": 3.0,
    "delay_spread_ns": 15.0,
    "peak_delay_ns_min": 0.0,
    "peak_delay_ns_max": 30.0,
    "adc_rms": 24.0,
    "adc_peak": 96.0,
}

# frequency search when offsets are drawn, from the preamble limit at 40 ppm
SWEEP_PPM_MAX = 40.0
SWEEP_PSR = 328
SWEEP_CONF_FACTOR = 0x70
SWEEP_LAG_TOL = 0

# early path ahead of the true first path, in ns and dB above the strongest path
EARLY_ADVANCE_NS = (10.0, 25.0)
EARLY_ABOVE_DB = (-6.0, 20.0)

# the same early path, silent through the preamble and SFD
STS_ONLY_KINDS = ("stsonly", "stsonly_hi", "stsonly_pulse")

# STS-only energy one pulse period ahead of a single true path, which clips in
# step with its pulses and blanks the CIR peak but not its leading edge
PULSE_PERIOD_KIND = "stsonly_pulse"
PULSE_PERIOD_CASE = {
    "code_len": 31,
    "spread": 3,
    "code_file": "pre_code_l31_i1.txt",
    "psr": 64,
    "sfd_len": 8,
    "sfd_table": "---+--+-",
    "sfd_thr": 0x80,
    "sfd_timeout": 256,
    "seg_count": 1,
    "seg_len": 16,
    "gap": 0,
    "sts_offset": 0,
    "channel": "los",
}
PULSE_PERIOD_ADVANCE_SAMPLES = (15.8, 16.2)
PULSE_PERIOD_ABOVE_DB = (0.0, 5.0)
PULSE_PERIOD_PEAK_LSB = (60.0, 96.0)
PULSE_PERIOD_WIN_PRE = (16, 48)

# Boosted STS behind a weak preamble copy. The STS pulses are sqrt(Np) times
# the copy, so the residue of a tap matches what the copy predicts at WIN_PRE.
BOOST_BELOW_FP_DB = 6.0
BOOST_KINDS = ("boost", "boost4", "boost_hi", "boost4_hi")

# The boosted STS over four segments keeps the noise per sample of the
# one-segment run, so its first path lies 6 dB higher after correlation. At
# 15 dB, 35 of 200 trial packets (seeds 930000 up) ended without a result.
BOOST4_SEG_COUNT = 4
BOOST4_GAP = 512
BOOST4_SNR_STEP_DB = 10 * math.log10(BOOST4_SEG_COUNT)

# The same attacks at high SNR, with the ADC levels drawn per packet in LSB
# in place of the first-path SNR. The gain of every attack is held at its
# preamble setting, so that energy which begins with the STS clips.
HIGH_SNR_KINDS = {"stsonly_hi": "stsonly", "boost_hi": "boost", "boost4_hi": "boost4",
                  PULSE_PERIOD_KIND: PULSE_PERIOD_KIND}
PULSE_PEAK_LSB = (30.0, 96.0)
NOISE_LSB = (0.3, 1.5)

# late peaks for the latency cases
LATENCY = [
    {"name": "lat_peak255_seg4", "win_pre": 62, "peak_ns": 193.3, "seg_count": 4, "gap": 0},
    {"name": "lat_winpre0_seg4", "win_pre": 0, "peak_ns": 150.0, "seg_count": 4, "gap": 512},
    {"name": "lat_winpre0_seg1", "win_pre": 0, "peak_ns": 120.0, "seg_count": 1, "gap": 0},
]


def sweep_settings(case, ppm_max):
    if ppm_max > SWEEP_PPM_MAX:
        raise ValueError(f"no preamble limit is specified beyond {SWEEP_PPM_MAX:g} ppm")
    block_chips = 8 * case["code_len"] * case["spread"]
    step = 2 ** 23 // block_chips
    half_bins = math.ceil(chan.freq_increment(ppm_max) / step - 0.5)

    # The timeout counts symbols from confirmation, which never comes before
    # the preamble starts, so the preamble and SFD together bound the wait.
    settings = {"psr": SWEEP_PSR, "bin_count": 2 * half_bins, "bin_step": step, "nco_start": 0,
                "conf_factor": SWEEP_CONF_FACTOR, "lag_tol": SWEEP_LAG_TOL, "sfd_timeout": SWEEP_PSR + case["sfd_len"]}

    # a field the channel model writes to no register would be dropped without a word
    written = set(chan.DEFAULTS) | {name for fields in chan.OPTIONAL_REGS.values() for name, _, _ in fields}
    unknown = sorted(set(settings) - written)
    if unknown:
        raise ValueError(f"the channel model writes no register for {' '.join(unknown)}")
    return settings


def packet_case(kind, seed, ppm=0.0, index=0, ppm_max=0.0):
    case = dict(chan.DEFAULTS, **RANGING)
    case.update(name=f"{kind}_{seed}", seed=seed, ppm=ppm)
    if ppm_max:
        case.update(sweep_settings(case, ppm_max))
    if kind == "latency":
        spec = LATENCY[index]
        case.update(name=spec["name"], win_pre=spec["win_pre"], seg_count=spec["seg_count"],
                    gap=spec["gap"], peak_delay_ns_min=spec["peak_ns"], peak_delay_ns_max=spec["peak_ns"])
    if kind in ("noise", "early", "nokey", "latency") + BOOST_KINDS + STS_ONLY_KINDS:
        case["fp_check"] = 0
    if kind in BOOST_KINDS + STS_ONLY_KINDS:
        case["gain_pre"] = 1
    if HIGH_SNR_KINDS.get(kind, kind) == "boost4":
        case.update(seg_count=BOOST4_SEG_COUNT, gap=BOOST4_GAP)
    if kind == "nokey":
        case["sts_nokey"] = 1
    if kind == PULSE_PERIOD_KIND:
        case.update(PULSE_PERIOD_CASE)
    if kind in HIGH_SNR_KINDS:
        levels = np.random.default_rng([seed, 0x4B])
        peak = PULSE_PERIOD_PEAK_LSB if kind == PULSE_PERIOD_KIND else PULSE_PEAK_LSB
        case.update(pulse_peak_lsb=round(float(levels.uniform(*peak)), 3),
                    noise_lsb=round(float(levels.uniform(*NOISE_LSB)), 4))
        if kind == PULSE_PERIOD_KIND:
            case["win_pre"] = int(levels.integers(PULSE_PERIOD_WIN_PRE[0], PULSE_PERIOD_WIN_PRE[1] + 1))
    draw = np.random.default_rng([seed, 0x3C])
    if kind == "cw":
        case.update(cw_sig_db=CW_SIG_DB, cw_freq_mhz=round(float(draw.uniform(-CW_FREQ_MHZ_MAX, CW_FREQ_MHZ_MAX)), 3))
    if kind == "sat":
        case.update(sat_segments=int(draw.integers(case["seg_count"])), sat_bursts=1, sat_len=SAT_LEN)
    return case


def write_case(case, path):
    with open(path, "w") as handle:
        for key, value in case.items():
            handle.write(f"{key} {value}\n")


@contextlib.contextmanager
def patched(name, replacement):
    original = getattr(chan, name)
    setattr(chan, name, replacement)
    try:
        yield original
    finally:
        setattr(chan, name, original)


# The offset branch of cuwb_chan.receive evaluates every pulse over the span
# of all paths, most of it outside the pulse support. This evaluates each path
# only over its own support, with the same expressions, so the samples differ
# from the original by the order of floating-point additions alone.
def sparse_receive(case, pulse_chips, pulse_amps, delays, gains, total_chips):
    samples = 2 * total_chips
    ratio = 1.0 + case["ppm"] * 1e-6
    reach = chan.PULSE_REACH
    out = np.zeros(samples, dtype=complex)
    for chips, amps, centre in chan.pulse_blocks(pulse_chips, pulse_amps, ratio):
        base = max(0, int(centre.min()) + int(np.floor(delays.min())) - reach)
        width = min(samples, int(centre.max()) + int(np.ceil(delays.max())) + reach + 1) - base
        if width <= 0:
            continue
        for delay, gain in zip(delays, gains):
            span = np.arange(int(np.floor(delay)) - reach, int(np.ceil(delay)) + reach + 1)
            index = centre[:, None] + span[None, :]
            offset = index * ratio - 2 * chips[:, None]
            value = amps[:, None] * (chan.pulse_shape((offset - delay) / 2.0) * gain)
            chan.add_samples(out[base:base + width], index, value, samples, base)

    rotation = chan.carrier(case["ppm"], samples)
    return out * rotation


# the trial and the final pass receive the same pulses, so the second reuses the first
class ReceiveCache:
    def __init__(self, original):
        self.original = original
        self.entries = []

    def __call__(self, case, pulse_chips, pulse_amps, delays, gains, total_chips):
        key = (case["ppm"], total_chips, pulse_chips, pulse_amps, delays, gains)
        for entry, value in self.entries:
            if entry[:2] == key[:2] and all(np.array_equal(a, b) for a, b in zip(entry[2:], key[2:])):
                return value.copy()
        if case["ppm"] == 0:
            value = self.original(case, pulse_chips, pulse_amps, delays, gains, total_chips)
        else:
            value = sparse_receive(case, pulse_chips, pulse_amps, delays, gains, total_chips)
        stored = (key[:2] + tuple(np.array(a, copy=True) for a in key[2:]), value.copy())
        self.entries = (self.entries + [stored])[-4:]
        return value


class Capture:
    def __init__(self):
        self.signal = None
        self.scale = None


def run_generate(case, kind, attack, capture, receive_cache=None):
    pulses = chan.sts_pulse_count(case)
    original_pulses = chan.packet_pulses
    original_receive = receive_cache or chan.receive
    original_quantise = chan.quantise

    # noise-only packets keep preamble and SFD and send no STS pulse
    def packet_pulses(case_, code, sfd, polarity, start_chip):
        chips, amps, rmarker, last_chip = original_pulses(case_, code, sfd, polarity, start_chip)
        if kind == "noise":
            chips, amps = chips[:-pulses], amps[:-pulses]
        return chips, amps, rmarker, last_chip

    # The early copy is computed 64 samples late and moved back, because the
    # channel kernel only spans non-negative delays.
    def receive(case_, chips, amps, delays, gains, total_chips):
        out = original_receive(case_, chips, amps, delays, gains, total_chips)
        if attack is None:
            return out
        fake = amps.copy()
        fake[-pulses:] = attack["polarity"] * attack["sts_ratio"]
        if "below_fp_db" in attack:
            level = np.abs(gains[0]) * 10 ** (-attack["below_fp_db"] / 20)
        else:
            level = np.max(np.abs(gains)) * 10 ** (attack["above_db"] / 20)
        gain = level * np.exp(2j * np.pi * attack["phase"])
        lead = 64
        delay = delays[0] - attack["advance_ns"] / SAMPLE_NS + lead
        if attack.get("sts_only"):
            chips, fake = chips[-pulses:], fake[-pulses:]
        early = original_receive(case_, chips, fake, np.array([delay]), np.array([gain]), total_chips)
        out[:-lead] += early[lead:]
        return out

    def quantise(signal, scale):
        if capture is not None:
            capture.signal = signal.copy()
            capture.scale = scale
        return original_quantise(signal, scale)

    with patched("packet_pulses", packet_pulses), patched("receive", receive), patched("quantise", quantise):
        return chan.generate(case)


def make_attack(case, kind="early"):
    rng = np.random.default_rng([case["seed"], 0xEA41])
    pulses = chan.sts_pulse_count(case)
    attack = {
        "advance_ns": float(rng.uniform(*EARLY_ADVANCE_NS)),
        "above_db": float(rng.uniform(*EARLY_ABOVE_DB)),
        "phase": float(rng.uniform()),
        "polarity": rng.choice([-1.0, 1.0], size=pulses),
        "sts_ratio": 1.0,
    }
    if kind in BOOST_KINDS:
        del attack["above_db"]
        attack.update(below_fp_db=BOOST_BELOW_FP_DB, sts_ratio=math.sqrt(pulses))

    # a single true path, so the level above the strongest path is the level above the true one
    if kind == PULSE_PERIOD_KIND:
        rng = np.random.default_rng([case["seed"], 0xEA42])
        attack.update(advance_ns=float(rng.uniform(*PULSE_PERIOD_ADVANCE_SAMPLES)) * SAMPLE_NS,
                      above_db=float(rng.uniform(*PULSE_PERIOD_ABOVE_DB)), phase=float(rng.uniform()),
                      polarity=rng.choice([-1.0, 1.0], size=pulses))
    if kind in STS_ONLY_KINDS:
        attack["sts_only"] = True
    return attack


def first_path_snr_db(case, truth):
    re = float(truth["path_re"].split(",")[0])
    im = float(truth["path_im"].split(",")[0])
    scale = float(truth["scale"])
    noise_power = 2.0 * (float(truth["noise_rms"]) / scale) ** 2
    return 10 * math.log10(chan.sts_pulse_count(case) * (re * re + im * im) / noise_power)


def generate(case, kind, folder, capture=None, early=True):
    attacked = early and kind in ("early",) + BOOST_KINDS + STS_ONLY_KINDS
    attack = make_attack(case, kind) if attacked else None
    cache = ReceiveCache(chan.receive)

    # the trial pass measures the noise, so the second lands on the target SNR
    if "noise_lsb" in case:
        final_case = dict(case)
    else:
        trial = dict(case, snr_db=0.0)
        first = run_generate(trial, kind, attack, None, cache)
        target = FP_SNR_DB
        if kind == "latency":
            target += 15.0
        if kind in HOSTILE_KINDS:
            target += HOSTILE_SNR_STEP_DB
        if kind == "boost4":
            target += BOOST4_SNR_STEP_DB
        snr_db = trial["snr_db"] + target - first_path_snr_db(case, first["truth"])
        final_case = dict(case, snr_db=round(snr_db, 6))
    result = run_generate(final_case, kind, attack, capture, cache)
    chan.write_stimulus(result, folder)
    info = {
        "snr_db": final_case["snr_db"],
        "fp_snr_db": first_path_snr_db(case, result["truth"]),
        "sat_chips": int(result["truth"]["sat_chips"]),
    }
    if attack is not None:
        info["early_advance_ns"] = attack["advance_ns"]
        if "above_db" in attack:
            info["early_above_db"] = attack["above_db"]
        else:
            info["early_below_fp_db"] = attack["below_fp_db"]
            info["early_sts_ratio"] = attack["sts_ratio"]
    if "noise_lsb" in case:
        info["pulse_peak_lsb"] = case["pulse_peak_lsb"]
        info["noise_lsb"] = case["noise_lsb"]
    return result, final_case, info

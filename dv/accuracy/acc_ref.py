import math

import numpy as np

TAP_NS = 1e9 / 998.4e6

# cuwb_fe constants
DC_SHIFT = 10
TABLE_GAIN = 2047
TABLE_SCALE = 2048

# chip skipped by the aligner, as written by acc_align
ALIGN_ABSENT = -(1 << 31)

# cuwb_fp defaults
QUANTILE = 32
NOISE_TAPS_FIRST = 192
STS_TAPS = 256


def table_gain():
    cos_v = round(TABLE_GAIN * math.cos(2 * math.pi * 0.5 / 1024))
    sin_v = round(TABLE_GAIN * math.sin(2 * math.pi * 0.5 / 1024))
    return complex(cos_v, -sin_v) / TABLE_SCALE


# front end in floating point

def dc_removed(samples, shift=DC_SHIFT):
    pairs = samples.reshape(-1, 2)
    scale = 2.0 ** -shift

    def one(x):
        first = x[:, 0].tolist()
        second = x[:, 1].tolist()
        y = np.empty_like(x)
        est_list = []
        acc = 0.0
        for a, b in zip(first, second):
            est = acc * scale
            est_list.append(est)
            acc += 2 * (a + b) - est
        est_all = np.array(est_list)
        y[:, 0] = 4 * x[:, 0] - est_all
        y[:, 1] = 4 * x[:, 1] - est_all
        return y

    return (one(pairs.real) + 1j * one(pairs.imag)).reshape(-1)


def table_rotation(index):
    angle = 2 * np.pi * (np.asarray(index, dtype=float) + 0.5) / 1024
    return (np.round(TABLE_GAIN * np.cos(angle)) - 1j * np.round(TABLE_GAIN * np.sin(angle))) / TABLE_SCALE


# The reference takes the table entry the NCO used for every sample and the
# sample the aligner presented for every chip, so only quantisation is left.
def float_sts_cir(samples, polarity, win_base, table_index, chip_offset):
    pulses = len(polarity)
    sign = np.where(polarity > 0, 1.0, -1.0)
    # pairs taken after the end of the packet are idle, with zero ADC samples
    if len(samples) < len(table_index):
        samples = np.concatenate([samples, np.zeros(len(table_index) - len(samples), dtype=complex)])
    y = dc_removed(samples)
    taken = min(len(y), len(table_index))
    y = y[:taken] * table_rotation(table_index[:taken])

    # aligned stream index to front-end sample, zero on a skipped chip
    index = win_base + 16 * np.arange(pulses)[:, None] + np.arange(STS_TAPS)[None, :]
    chip = index >> 1
    offset = np.where(chip < len(chip_offset), chip_offset[np.minimum(chip, len(chip_offset) - 1)], ALIGN_ABSENT)
    present = offset != ALIGN_ABSENT
    source = index + np.where(present, offset, 0)

    # the front end reads zero past its last sample, as after a late SFD match
    present &= source < taken
    return sign @ np.where(present, y[np.minimum(source, taken - 1)], 0.0)


def cir_error_sigma(pulses):
    # adc rounding through the x4 gain, dc estimate, derotator rounding
    gain = abs(table_gain())
    per_pulse = gain * gain * (16 + 1) / 12 + 1 / 12
    return math.sqrt(pulses * per_pulse)


# cuwb_fp noise floor

def noise_start(win_pre):
    return min(224, max(NOISE_TAPS_FIRST, win_pre + 160))


def pack(power):
    x = np.asarray(power, dtype=np.float64)
    out = np.floor(x).astype(np.int64)
    big = x >= 1024
    if np.any(big):
        exponent = np.frexp(x[big])[1] - 1
        mant = np.floor(np.ldexp(x[big], -(exponent - 10))).astype(np.int64) - 1024
        out[big] = (exponent - 9).astype(np.int64) * 1024 + mant
    return out


def lin(code):
    code = np.asarray(code, dtype=np.int64)
    e = code >> 10
    m = code & 1023
    return np.where(e == 0, m, (1024 + m) * np.ldexp(1.0, np.maximum(e - 1, 0)))


def noise_code(powers, quantile=QUANTILE):
    codes = pack(powers)
    bins = np.minimum(63, codes // 512)
    count = bins.shape[-1]
    k = count * quantile // 64
    ordered = np.sort(bins, axis=-1)
    b = ordered[..., k]
    lo = np.sum(bins < b[..., None], axis=-1)
    cnt = np.sum(bins == b[..., None], axis=-1)
    r = k - lo
    return 512 * b + (2 * r + 1) * 256 // cnt


def expected_tap_noise(noise_rms, pulses):
    gain = abs(table_gain())
    adc = 2 * (noise_rms ** 2 + 1 / 12)
    dc = 2 * (4 * noise_rms ** 2 / 2 ** DC_SHIFT + 1 / 12)
    per_sample = gain * gain * (16 * adc + dc) + 2 / 12
    return pulses * per_sample


def reference_ratios(mean_power, draws, rng, taps=STS_TAPS - NOISE_TAPS_FIRST):
    powers = np.floor(mean_power * rng.exponential(size=(draws, taps)))
    return lin(noise_code(powers)) / mean_power


def order_statistic(taps=STS_TAPS - NOISE_TAPS_FIRST, quantile=QUANTILE):
    k = taps * quantile // 64
    terms = 1.0 / (taps - np.arange(k + 1))
    return float(np.sum(terms)), float(math.sqrt(np.sum(terms ** 2)))


def ks_statistic(a, b):
    a = np.sort(a)
    b = np.sort(b)
    grid = np.concatenate([a, b])
    fa = np.searchsorted(a, grid, side="right") / len(a)
    fb = np.searchsorted(b, grid, side="right") / len(b)
    return float(np.max(np.abs(fa - fb)))

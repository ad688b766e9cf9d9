#!/usr/bin/env python3
"""Fixed error of the signal path at 1024-QAM, stage by stage, on bit-true stage models."""

import argparse
import itertools
import pathlib
import re
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "scripts" / "farrow"))
import farrow  # noqa: E402

# SIGNAL
ROLLOFF = 0.15
LEVELS = 32  # levels per rail, +-1 to +-31
SYMBOL_POWER = 2.0 * (LEVELS**2 - 1) / 3.0  # mean |a|^2 in level units
LEVEL_LSB = 256  # 16-bit paths keep the 256-QAM signal level at 1024-QAM
INPUT_RMS = 2047.0 * 10 ** (-15.0 / 20.0)  # complex RMS of the 12-bit input
FRONT_OFFSET = 0.12  # carrier offset ahead of the derotator, in Rs
DEROT_OFFSETS = (0.0002, 0.002, 0.01, 0.03, 0.06, 0.1, 0.12)
EQ_TAPS = 32
EQ_CENTRE = 16
RIDGE = 1e-8  # of the mean regressor power
SEED = 11

# TARGETS
TARGET_SUM_DB = -50.0
TARGET_INTERP_DB = -53.0

# RATIOS
# Every ratio word is a multiple of 2^11, so a period of word / 2^11 symbols is
# exactly 16,384 samples at the interpolator input. The last two words are the
# nearest of that form inside 2.05 and 4.6 samples per symbol.
ENDS = (999 << 14, 1781 << 12)
STAGE_WORDS = tuple(sorted(tuple(m << 17 for m in (56, 64, 75, 89, 107, 124)) + ENDS))
INTERP_WORDS = tuple(sorted(tuple(m << 17 for m in range(56, 125, 2)) + ENDS))
EQ_WORDS = (56 << 17, 89 << 17, 124 << 17)
MAX_BAUD = 6.92e6
INPUT_RATE = 16e6

# FIXED POINT OF THE RELEASE
HB_FRAC = 16
AGC_MANT_FRAC = 14
INTERP_XR_FRAC = 17
INTERP_ACC_FRAC = 19
DEROT_AMPLITUDE = 32767
EQ_TAP_FRAC = 18
EQ_TAP_W = 20
EQ_MULT_SHIFT = 4
EQ_LMS_DELAY = 4


def sv_array(path, name):
    """Integer values of one constant array of a generated package."""
    text = (ROOT / path).read_text()
    found = re.search(rf"\b{name}\s*\[[^\]]*\]\s*=\s*'\{{(.*?)\}};", text, re.S)
    if not found:
        sys.exit(f"no array {name} in {path}")
    values = []
    for item in found.group(1).split(","):
        item = item.strip()
        sign = -1 if item.startswith("-") else 1
        digits = re.search(r"(?:'s?d)?(\d+)$", item)
        if not digits:
            sys.exit(f"cannot read {item!r} in {name} of {path}")
        values.append(sign * int(digits.group(1)))
    return np.array(values, dtype=np.int64)


def floor_div(value, shift):
    return np.floor(value / 2.0**shift)


def sat(value, bits):
    return np.clip(value, -(2 ** (bits - 1)), 2 ** (bits - 1) - 1)


def db(value):
    return 10.0 * np.log10(max(value, 1e-30))


# PERIODIC TEST SIGNAL
class Case:
    """Noiseless 1024-QAM at roll-off 0.15, periodic over N symbols."""

    def __init__(self, word, decimation, seed):
        self.word = word
        self.decimation = decimation
        self.sps = 2.0**25 / word
        self.baud = INPUT_RATE / (self.sps * decimation)
        self.n = word >> 11
        self.input_len = 16384 * decimation
        rng = np.random.default_rng(seed)
        self.a = (2 * rng.integers(0, LEVELS, self.n) - LEVELS + 1) + 1j * (
            2 * rng.integers(0, LEVELS, self.n) - LEVELS + 1)
        self.edge = int(np.floor((1.0 + ROLLOFF) * self.n / 2.0))
        self.lines = np.arange(-self.edge, self.edge + 1)
        self.shape = np.sqrt(raised_cosine(self.lines / self.n))
        self.spectrum = np.fft.fft(self.a)[self.lines % self.n] * self.shape
        self.front_shift = int(round(FRONT_OFFSET * self.n))

    def samples(self, size, offset, shift=0):
        """Signal on a grid of size points per period, the first at offset symbols."""
        bins = np.zeros(size, dtype=complex)
        freq = self.lines + shift
        bins[freq % size] = self.spectrum * np.exp(2j * np.pi * freq * offset / self.n)
        return np.fft.ifft(bins) * size / self.n

    def matched(self, error, offset, shift=0):
        """T/2 samples at the output of an exact matched filter, from an error on any grid."""
        size = len(error)
        freq = self.lines + shift
        lines = np.fft.fft(error)[freq % size] * (self.n / size) * np.exp(-2j * np.pi * freq * offset / self.n)
        bins = np.zeros(2 * self.n, dtype=complex)
        bins[self.lines % (2 * self.n)] = lines * self.shape
        return np.fft.ifft(bins) * 2

    def exact_matched(self):
        bins = np.zeros(2 * self.n, dtype=complex)
        bins[self.lines % (2 * self.n)] = self.spectrum * self.shape
        return np.fft.ifft(bins) * 2

    def residual(self, half, taps):
        """Error power at the slicer over the symbol power, after a least-squares
        fit of taps at T/2 centred on the on-time sample."""
        if taps == 1:
            regress = half[0::2][:, None]
        else:
            index = 2 * np.arange(self.n)[:, None] + EQ_CENTRE - np.arange(taps)[None, :]
            regress = half[index % len(half)]
        weights = fit(regress, self.a)
        return np.mean(np.abs(self.a - regress @ weights) ** 2) / SYMBOL_POWER

    def shares(self, error, offset, shift=0):
        half = self.exact_matched() + self.matched(error, offset, shift)
        return self.residual(half, 1), self.residual(half, EQ_TAPS)


def fit(regress, target):
    """Least-squares taps with a small ridge. The T/2 samples carry nothing above
    (1 + roll-off) / 2 of the symbol rate, so a plain fit of a noiseless signal
    grows taps in that empty band that an LMS equalizer started from its centre
    tap never acquires, and that would overflow the tap words."""
    gram = regress.conj().T @ regress
    ridge = RIDGE * np.real(np.trace(gram)) / len(gram)
    return np.linalg.solve(gram + ridge * np.eye(len(gram)), regress.conj().T @ target)


def raised_cosine(freq):
    freq = np.abs(freq)
    low, high = (1.0 - ROLLOFF) / 2.0, (1.0 + ROLLOFF) / 2.0
    out = np.where(freq <= low, 1.0, 0.0)
    slope = (freq > low) & (freq < high)
    out[slope] = 0.5 * (1.0 + np.cos(np.pi / ROLLOFF * (freq[slope] - low)))
    return out


def round_complex(value):
    return np.floor(value.real + 0.5) + 1j * np.floor(value.imag + 0.5)


# STAGES
def input_stage(case):
    scale = INPUT_RMS / np.sqrt(SYMBOL_POWER)
    x = case.samples(case.input_len, 0.0, case.front_shift) * scale
    rounded = round_complex(x)
    quant = np.clip(rounded.real, -2048, 2047) + 1j * np.clip(rounded.imag, -2048, 2047)
    return case.shares((quant - x) / scale, 0.0, case.front_shift)


def halfband_taps(coef, pairs):
    taps = np.zeros(4 * pairs - 1, dtype=np.int64)
    centre = 2 * pairs - 1
    taps[centre] = 1 << (HB_FRAC - 1)
    for k, value in enumerate(coef, start=1):
        taps[centre + 2 * k - 1] = taps[centre - 2 * k + 1] = value
    return taps


def circular_fir(x, taps, step, first):
    """y[j] = sum over i of taps[i] x[step j + first - i], indices modulo the period."""
    outputs = len(x) // step
    index = step * np.arange(outputs)[:, None] + first - np.arange(len(taps))[None, :]
    return x[index % len(x)] @ taps


def halfband_stage(case, hb1, hb2):
    if case.decimation == 1:
        return 0.0, 0.0
    scale = INPUT_RMS / np.sqrt(SYMBOL_POWER)
    x = case.samples(case.input_len, 0.0, case.front_shift) * scale
    step = case.n / case.input_len
    first = np.floor(circular_fir(x.real, hb1, 2, 1) / 2**14 + 0.5) + 1j * np.floor(
        circular_fir(x.imag, hb1, 2, 1) / 2**14 + 0.5)
    if case.decimation == 2:
        out, delay = first, 10
    else:
        out = np.floor(circular_fir(first.real, hb2, 2, 0) / 2**16 + 0.5) + 1j * np.floor(
            circular_fir(first.imag, hb2, 2, 0) / 2**16 + 0.5)
        delay = 40
    reference = case.samples(len(out), -delay * step, case.front_shift) * 4 * scale
    return case.shares((out - reference) / (4 * scale), -delay * step, case.front_shift)


def agc_stage(case, mant_bits):
    """Applied gain toggling between two neighbouring steps at every 4,096-sample update."""
    scale = 4 * INPUT_RMS / np.sqrt(SYMBOL_POWER)
    x = case.samples(case.input_len // case.decimation, 0.0, case.front_shift) * scale
    steps = 2**mant_bits
    wanted = np.log2(LEVEL_LSB / scale)
    boundary = np.round(wanted * steps) / steps
    out = np.zeros_like(x)
    for window in range(len(x) // 4096):
        gain = boundary + (0.5 if window % 2 else -0.5) / steps
        whole = int(np.floor(gain))
        mant = round(2**AGC_MANT_FRAC * 2 ** ((np.floor((gain - whole) * steps) + 0.5) / steps))
        part = x[window * 4096:(window + 1) * 4096] * mant
        shift = AGC_MANT_FRAC - whole
        out[window * 4096:(window + 1) * 4096] = sat(floor_div(part.real + 2 ** (shift - 1), shift), 16) + 1j * sat(
            floor_div(part.imag + 2 ** (shift - 1), shift), 16)
    reference = x * 2**boundary
    return case.shares((out - reference) / LEVEL_LSB, 0.0, case.front_shift)


def interp_pieces(form):
    """Centred piece coefficients, from the package for the release form."""
    if form == (farrow.LENGTH, farrow.DEGREE, farrow.STOP_WEIGHT):
        path = "rtl/interp/dh_interp_coef_pkg.sv"
        return np.array([sv_array(path, f"C{p}") for p in range(farrow.DEGREE + 1)]).T
    length, degree, stop_weight = form
    centred = farrow.to_centred(farrow.design(length, degree, stop_weight=stop_weight))
    return np.round(centred * 2**farrow.COEF_FRAC).astype(np.int64)


def farrow_weights(mu, pieces):
    """Tap weights of the RTL for phases mu (Q0.24), oldest output first."""
    u_frac, w_shift = farrow.U_FRAC, farrow.COEF_FRAC + farrow.U_FRAC - farrow.W_FRAC
    u = (mu >> 7) - (1 << 16)
    powers = [np.ones_like(u) << u_frac, u]
    for p in range(2, pieces.shape[1]):
        half = powers[p // 2] * powers[p - p // 2]
        powers.append(half >> u_frac)
    even = sum(pieces[:, p][None, :] * powers[p][:, None] for p in range(0, pieces.shape[1], 2))
    odd = sum(pieces[:, p][None, :] * powers[p][:, None] for p in range(1, pieces.shape[1], 2))
    half_taps = pieces.shape[0]
    before = (even + odd)[:, ::-1] >> w_shift
    after = (even - odd) >> w_shift
    return np.hstack([before, after]), half_taps


def interp_stage(case, pieces):
    ratio = case.word
    gain = ratio >> 8
    period = case.input_len // case.decimation
    x = case.samples(period, 0.0, case.front_shift) * LEVEL_LSB
    count = 3 * period
    tau = (np.arange(count, dtype=np.int64) + 1) * ratio
    whole, mu = tau >> 24, tau & ((1 << 24) - 1)
    weights, half_taps = farrow_weights(mu, pieces)
    xs = x[np.arange(count) % period]
    xr_shift = 15 + 16 - INTERP_XR_FRAC
    xr_re = np.floor(xs.real * gain / 2**xr_shift).astype(np.int64)
    xr_im = np.floor(xs.imag * gain / 2**xr_shift).astype(np.int64)
    shift = farrow.W_FRAC + INTERP_XR_FRAC - INTERP_ACC_FRAC
    # accumulator index k + half_taps holds output k
    target = whole[:, None] + 1 + np.arange(2 * half_taps)[None, :]
    size = whole[-1] + 2 * half_taps + 2
    acc_re = np.bincount(target.ravel(), ((weights * xr_re[:, None]) >> shift).ravel(), size)
    acc_im = np.bincount(target.ravel(), ((weights * xr_im[:, None]) >> shift).ravel(), size)
    acc_re, acc_im = np.rint(acc_re).astype(np.int64), np.rint(acc_im).astype(np.int64)
    first = 2 * case.n + half_taps
    out_shift = INTERP_ACC_FRAC - 15
    half = 1 << (out_shift - 1)
    out = (sat((acc_re[first:first + 2 * case.n] + half) >> out_shift, 16)
           + 1j * sat((acc_im[first:first + 2 * case.n] + half) >> out_shift, 16))
    offset = -1.0 / case.sps
    reference = case.samples(2 * case.n, offset, case.front_shift) * LEVEL_LSB
    return case.shares((out - reference) / LEVEL_LSB, offset, case.front_shift)


def sine_table(bits):
    if bits == 10:
        path = "rtl/derot/dh_derot_table_pkg.sv"
        return sv_array(path, "SIN_QUARTER"), sv_array(path, "COS_QUARTER")
    quarter = 2 ** (bits - 2)
    angle = 2 * np.pi * np.arange(quarter) / 2**bits
    return np.round(DEROT_AMPLITUDE * np.sin(angle)).astype(np.int64), np.round(
        DEROT_AMPLITUDE * np.cos(angle)).astype(np.int64)


def table_entry(index, bits, table, exact_axes):
    sin_q, cos_q = table
    quarter = 2 ** (bits - 2)
    quad, j = index // quarter, index % quarter
    s, c = sin_q[j], cos_q[j].copy()
    if exact_axes:
        c = np.where(j == 0, 32768, c)
    cos = np.choose(quad, [c, -s, -c, s])
    sin = np.choose(quad, [s, c, -s, -c])
    return cos, sin


def derot_stage(case, bits):
    table = sine_table(bits)
    s = case.samples(2 * case.n, 0.0) * LEVEL_LSB
    worst = (0.0, 0.0, 0.0)
    for offset in DEROT_OFFSETS:
        step = int(round(offset / 2 * 2**24))
        theta = (12345 + step * np.arange(2 * case.n, dtype=np.int64)) % (1 << 24)
        x = s * np.exp(2j * np.pi * theta / 2**24)
        index = ((theta + 2 ** (23 - bits)) >> (24 - bits)) % 2**bits
        cos, sin = table_entry(index, bits, table, exact_axes=False)
        y = sat(np.floor((x.real * cos + x.imag * sin + 2**14) / 2**15), 16) + 1j * sat(
            np.floor((x.imag * cos - x.real * sin + 2**14) / 2**15), 16)
        shares = case.shares((y - s) / LEVEL_LSB, 0.0)
        if shares[1] > worst[2]:
            worst = (offset, *shares)
    return worst


def mf_taps():
    half = sv_array("rtl/mf/dh_mf_srrc_pkg.sv", "SRRC_BUILTIN")
    return np.concatenate([half, half[-2::-1]])


def mf_output(case, taps):
    x = case.samples(2 * case.n, 0.0) * LEVEL_LSB
    index = np.arange(2 * case.n)[:, None] - np.arange(len(taps))[None, :]
    line = x[index % len(x)]
    y = sat(np.floor((line.real @ taps + 2**14) / 2**15), 16) + 1j * sat(np.floor((line.imag @ taps + 2**14) / 2**15), 16)
    # the output of sample n is centred on sample n - 20
    return np.roll(y, -(len(taps) // 2))


def mf_stage(case, taps):
    half = mf_output(case, taps) / LEVEL_LSB
    return case.residual(half, 1), case.residual(half, EQ_TAPS)


def rotator_stage(bits, seed, symbols=20000):
    """Symbol-rate rotation by the phase loop's table index. A loop that holds the
    mean phase right alternates between the two entries around the carrier phase,
    so the error is taken at that duty, worst case over the phase."""
    table = sine_table(bits)
    rng = np.random.default_rng(seed)
    step = 1 << (32 - bits)
    worst = 0.0
    for base in (3, 2**bits // 8 + 5, 2**bits // 3 + 1, 2**bits - 7):
        for fraction in np.linspace(0.1, 0.9, 9):
            a = (2 * rng.integers(0, LEVELS, symbols) - LEVELS + 1) + 1j * (
                2 * rng.integers(0, LEVELS, symbols) - LEVELS + 1)
            theta = (base + fraction) * step
            index = (base + (rng.random(symbols) < fraction)) % 2**bits
            y = a * LEVEL_LSB * np.exp(2j * np.pi * theta / 2**32)
            cos, sin = table_entry(index, bits, table, exact_axes=True)
            z = sat(np.floor((y.real * cos + y.imag * sin + 2**14) / 2**15), 16) + 1j * sat(
                np.floor((y.imag * cos - y.real * sin + 2**14) / 2**15), 16)
            worst = max(worst, np.mean(np.abs(z / LEVEL_LSB - a) ** 2) / SYMBOL_POWER)
    return worst, worst


def eq_stage(case, taps, step_shift):
    """Delayed decision-directed LMS with the RTL's words and roundings, from the
    least-squares taps, against the least-squares floor on the same input."""
    x = mf_output(case, taps)
    n = case.n
    index = 2 * np.arange(n)[:, None] + EQ_CENTRE - np.arange(EQ_TAPS)[None, :]
    regress = x[index % len(x)]
    weights = fit(regress / LEVEL_LSB, case.a)
    floor = np.mean(np.abs(case.a - regress / LEVEL_LSB @ weights) ** 2) / SYMBOL_POWER
    tap_re = np.round(weights.real * 2**EQ_TAP_FRAC).astype(np.int64)
    tap_im = np.round(weights.imag * 2**EQ_TAP_FRAC).astype(np.int64)
    reg_re = regress.real.astype(np.int64)
    reg_im = regress.imag.astype(np.int64)
    dec = case.a * LEVEL_LSB
    err_re = np.zeros(EQ_LMS_DELAY, dtype=np.int64)
    err_im = np.zeros(EQ_LMS_DELAY, dtype=np.int64)
    passes = 3
    power = 0.0
    for step in range(passes * n):
        k = step % n
        w_re, w_im = tap_re >> EQ_MULT_SHIFT, tap_im >> EQ_MULT_SHIFT
        xr, xi = reg_re[k], reg_im[k]
        k1 = (w_re * (xr + xi)) >> 6
        k2 = (xr * (w_im - w_re)) >> 6
        k3 = (xi * (w_re + w_im)) >> 6
        z_re = int(sat((k1.sum() - k3.sum()) >> 8, 16))
        z_im = int(sat((k1.sum() + k2.sum()) >> 8, 16))
        e_re = int(sat(int(dec[k].real) - z_re, 16))
        e_im = int(sat(int(dec[k].imag) - z_im, 16))
        if step >= (passes - 1) * n:
            power += e_re**2 + e_im**2

        # update with the error and regressor of the symbol four earlier
        slot = step % EQ_LMS_DELAY
        old = (step - EQ_LMS_DELAY) % n
        if step >= EQ_LMS_DELAY:
            er, ei = err_re[slot], err_im[slot]
            pr, pi = reg_re[old], reg_im[old]
            m1 = pr * (er + ei)
            m2 = er * (pr + pi)
            m3 = ei * (pr - pi)
            for tap, u in ((tap_re, m1 - m3), (tap_im, m1 - m2)):
                tap += (u >> step_shift) + ((u >> (step_shift - 1)) & 1)
                np.clip(tap, -(2 ** (EQ_TAP_W - 1)), 2 ** (EQ_TAP_W - 1) - 1, out=tap)
        err_re[slot], err_im[slot] = e_re, e_im
    bit_true = power / n / LEVEL_LSB**2 / SYMBOL_POWER
    return max(bit_true - floor, 0.0), bit_true, floor


# REPORT
class Config:
    def __init__(self, name, derot_bits, rotator_bits, agc_bits, form):
        self.name = name
        self.derot_bits = derot_bits
        self.rotator_bits = rotator_bits
        self.agc_bits = agc_bits
        self.form = form


RELEASE = Config("release 1.0", 10, 10, 8, (farrow.LENGTH, farrow.DEGREE, farrow.STOP_WEIGHT))

STAGES = (
    ("input", "input quantization, 12 bits"),
    ("halfband", "halfbands"),
    ("agc", "AGC gain step"),
    ("interp", "interpolator"),
    ("derot", "derotator sine table"),
    ("mf", "matched filter coefficients"),
    ("rotator", "phase rotator sine table"),
    ("eq", "equalizer arithmetic, taps, update"),
)


def measure(config, step_shift, seed):
    hb1 = halfband_taps(sv_array("rtl/decim/dh_decim_pkg.sv", "HB1_COEF"), 6)
    hb2 = halfband_taps(sv_array("rtl/decim/dh_decim_pkg.sv", "HB2_COEF"), 8)
    pieces = interp_pieces(config.form)
    taps = mf_taps()
    rotator = rotator_stage(config.rotator_bits, seed)

    interp = {}
    for word in INTERP_WORDS:
        interp[word] = interp_stage(Case(word, 1, seed + (word >> 11)), pieces)
    eq = {}
    for word in EQ_WORDS:
        eq[word] = eq_stage(Case(word, 1, seed + (word >> 11)), taps, step_shift)
    eq_worst = max(v[0] for v in eq.values())

    rows = []
    for decimation in (1, 2, 4):
        for word in STAGE_WORDS:
            case = Case(word, decimation, seed + (word >> 11) + decimation)
            if decimation == 1 and case.baud > MAX_BAUD:
                continue
            derot = derot_stage(case, config.derot_bits)
            shares = {
                "input": input_stage(case),
                "halfband": halfband_stage(case, hb1, hb2),
                "agc": agc_stage(case, config.agc_bits),
                "interp": interp[word] if word in interp else interp_stage(case, pieces),
                "derot": derot[1:],
                "mf": mf_stage(case, taps),
                "rotator": rotator,
                "eq": (eq_worst, eq_worst),
            }
            rows.append((case, shares, derot[0]))
    return rows, interp, eq


def report(config, rows, interp, eq, step_shift):
    print(f"{config.name}: sine tables of {2**config.derot_bits} (derotator) and {2**config.rotator_bits} "
          f"(rotator) entries, AGC gain in 1/{2**config.agc_bits} octave steps, interpolator L={config.form[0]} "
          f"P={config.form[1]}, LMS step shift {step_shift}")
    header = f"{'D':>2} {'sps':>6} {'MBd':>6} " + " ".join(f"{key:>9}" for key, _ in STAGES) + f" {'sum':>7}"
    print("Shares in dB of the symbol power after a 32-tap T/2 least-squares equalizer")
    print(header)
    sums = []
    for case, shares, _ in rows:
        total = sum(value[1] for value in shares.values())
        sums.append(total)
        cells = [f"{'-' if shares[key][1] == 0 else f'{db(shares[key][1]):.1f}':>9}" for key, _ in STAGES]
        print(f"{case.decimation:>2} {case.sps:>6.3f} {case.baud / 1e6:>6.3f} " + " ".join(cells) + f" {db(total):>7.1f}")

    print()
    print(f"{'stage':<36} {'before eq dB':>12} {'after eq dB':>12}")
    for key, label in STAGES:
        before = max(shares[key][0] for _, shares, _ in rows)
        after = max(shares[key][1] for _, shares, _ in rows)
        print(f"{label:<36} {db(before):>12.1f} {db(after):>12.1f}")
    worst = max(sums)
    before_sum = max(sum(v[0] for v in shares.values()) for _, shares, _ in rows)
    print(f"{'sum, worst case':<36} {db(before_sum):>12.1f} {db(worst):>12.1f}")

    interp_worst = max(interp.items(), key=lambda item: item[1][1])
    interp_raw = max(interp.items(), key=lambda item: item[1][0])
    print()
    print(f"Interpolator over {len(interp)} ratios from {2**25 / max(interp):.3f} to {2**25 / min(interp):.3f} "
          f"samples per symbol: {db(interp_raw[1][0]):.1f} dB before the equalizer (at {2**25 / interp_raw[0]:.3f}), "
          f"{db(interp_worst[1][1]):.1f} dB after it (at {2**25 / interp_worst[0]:.3f})")
    derot_case, _, derot_offset = max(rows, key=lambda row: row[1]["derot"][1])
    print(f"Derotator worst at a carrier offset of {100 * derot_offset:g}% of the symbol rate "
          f"(D = {derot_case.decimation}, {derot_case.sps:.3f} samples per symbol), offsets "
          + ", ".join(f"{100 * offset:g}" for offset in DEROT_OFFSETS) + "%")
    for word, (share, bit_true, floor) in eq.items():
        print(f"Equalizer at {2**25 / word:.3f} samples per symbol: bit-true LMS {db(bit_true):.1f} dB, "
              f"least-squares floor {db(floor):.1f} dB, share {db(share):.1f} dB")
    met_sum = worst <= 10 ** (TARGET_SUM_DB / 10)
    met_interp = interp_worst[1][1] <= 10 ** (TARGET_INTERP_DB / 10)
    print(f"Sum {db(worst):.1f} dB (target {TARGET_SUM_DB:.0f}), {'met' if met_sum else 'MISSED'}; "
          f"interpolator {db(interp_worst[1][1]):.1f} dB (about {TARGET_INTERP_DB:.0f}), "
          f"{'met' if met_interp else 'MISSED'}")
    print()
    return met_sum and met_interp


def combinations(release_rows, proposed_rows, changes):
    """Worst sum over the cases with the shares of the named stages taken from the proposal."""
    worst = 0.0
    for (_, release, _), (_, proposed, _) in zip(release_rows, proposed_rows):
        worst = max(worst, sum((proposed if key in changes else release)[key][1] for key, _ in STAGES))
    return worst


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--derot-bits", type=int, default=10, help="table index bits of the derotator")
    parser.add_argument("--rotator-bits", type=int, default=12, help="table index bits of the phase rotator")
    parser.add_argument("--agc-bits", type=int, default=8, help="fraction bits of the applied AGC gain")
    parser.add_argument("--step-shift", type=int, default=16, help="LMS step shift at 256 LSBs per level")
    parser.add_argument("--seed", type=int, default=SEED, help="seed of the symbols")
    args = parser.parse_args()

    release_rows, interp, eq = measure(RELEASE, args.step_shift, args.seed)
    report(RELEASE, release_rows, interp, eq, args.step_shift)
    proposed = Config("proposed", args.derot_bits, args.rotator_bits, args.agc_bits, farrow.PROPOSED)
    proposed_rows, interp, eq = measure(proposed, args.step_shift, args.seed)
    met = report(proposed, proposed_rows, interp, eq, args.step_shift)

    changed = [key for key, _ in STAGES
               if any(abs(db(p[key][1]) - db(r[key][1])) > 0.05 for (_, r, _), (_, p, _) in zip(release_rows, proposed_rows))]
    print("Worst sum with the proposal taken for some stages only")
    for count in range(len(changed) + 1):
        for subset in itertools.combinations(changed, count):
            label = ", ".join(subset) if subset else "none (release 1.0)"
            print(f"  {label:<40} {db(combinations(release_rows, proposed_rows, subset)):>6.1f} dB")
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())

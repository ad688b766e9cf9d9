#!/usr/bin/env python3
"""Level-step detection of the AGC on shaped QAM: false detections and latency."""

import argparse
import math
import sys

import numpy as np

ROLLOFF = 0.15
SPAN = 10  # symbols each side of the pulse
SLOT = 16  # samples of a channel's slot at the AGC, D = 1
FAST_MIN = 8
LOW_RUN = 16
RISE_LIMITS = (12, 24, 28)  # Hu in base powers at or below 2.67, to 4 and above 4 samples per symbol
FALL_LIMITS = (10, 12, 16)  # Hd
BUILTIN = {16: 2560, 32: 5120, 64: 10752, 128: 20992, 256: 43520}


# SIGNAL
def srrc(t, beta):
    out = np.empty_like(t)
    zero = np.abs(t) < 1e-9
    edge = np.abs(np.abs(4 * beta * t) - 1) < 1e-9
    rest = ~(zero | edge)
    out[zero] = 1 - beta + 4 * beta / np.pi
    out[edge] = beta / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta))
                                     + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
    tr = t[rest]
    out[rest] = (np.sin(np.pi * tr * (1 - beta)) + 4 * beta * tr * np.cos(np.pi * tr * (1 + beta))) / (
        np.pi * tr * (1 - (4 * beta * tr) ** 2))
    return out


def constellation(order):
    side = int(round(math.sqrt(order)))
    if side * side == order:
        levels = np.arange(-side + 1, side, 2)
        return (levels[:, None] + 1j * levels[None, :]).ravel()
    # cross orders lose the corners of the next square
    side = {32: 6, 128: 12}[order]
    corner = {32: 4, 128: 8}[order]
    levels = np.arange(-side + 1, side, 2)
    points = (levels[:, None] + 1j * levels[None, :]).ravel()
    return points[~((np.abs(points.real) > corner) & (np.abs(points.imag) > corner))]


def shaped(order, sps, samples, rng):
    """Unit-power shaped QAM sampled at sps samples per symbol, random phase."""
    points = constellation(order)
    symbols = points[rng.integers(0, len(points), int(samples / sps) + 2 * SPAN + 4)]
    symbols = symbols / np.sqrt(np.mean(np.abs(points) ** 2))
    t = np.arange(samples) / sps + SPAN + 1 + rng.random()
    base = np.floor(t).astype(np.int64)
    frac = t - base
    y = np.zeros(samples, complex)
    for j in range(-SPAN, SPAN + 1):
        y += symbols[base - j] * srrc(frac + j, ROLLOFF)
    return y / np.sqrt(np.mean(np.abs(y) ** 2))


# RULES
class Rules:
    """Sample tests of the AGC at setpoint S and a samples-per-symbol band."""

    def __init__(self, setpoint, sps, rise_limits=RISE_LIMITS, fall_limits=FALL_LIMITS):
        self.setpoint = setpoint
        n = next(k for k in range(9) if 4**k >= setpoint or k == 8)
        self.n = n
        self.window = 32767 if 7 + n >= 15 else 1 << (7 + n)
        p = setpoint.bit_length() - 1
        f = ((8 * setpoint) >> p) - 8
        j = 8 * (p % 2) + f
        root = round(32 * math.sqrt((1 + ((j & 7) + 0.5) / 8) * 2 ** (j >> 3)))
        self.low = (root << (p // 2)) >> 2
        self.base = (setpoint << 10) >> (2 * n)
        ratio = int(2 / sps * (1 << 24))
        band = (ratio >> 22) & 3
        near, mid, far = rise_limits
        self.rise_limit = self.base * {3: near, 2: mid}.get(band, far)
        near, mid, far = fall_limits
        self.fall_limit = self.base * {3: near, 2: mid}.get(band, far)
        self.rise_drift = 2 * self.base
        self.fall_drift = (5 * self.base) >> 4
        self.rms = math.sqrt(1024 * setpoint)

    def rails(self, y):
        re = np.clip(np.round(y.real * self.rms), -32768, 32767).astype(np.int64)
        im = np.clip(np.round(y.imag * self.rms), -32768, 32767).astype(np.int64)
        return re, im

    def coarse(self, rail):
        half = (1 << (self.n - 1)) if self.n else 0
        return np.minimum((np.abs(rail) + half) >> self.n, 127)

    def tests(self, y):
        re, im = self.rails(y)
        cr, ci = self.coarse(re), self.coarse(im)
        level = cr * cr + ci * ci
        out = (np.abs(re) >= self.window) | (np.abs(im) >= self.window)
        low = (np.abs(re) < self.low) & (np.abs(im) < self.low)
        power = (re * re + im * im).astype(np.float64)
        return level, out, low, power


def first_cusum(increment, limit):
    """First index at which max(0, U + increment) reaches limit from U = 0, or None."""
    total = np.cumsum(increment)
    floor = np.minimum.accumulate(np.minimum(total, 0))
    hit = np.flatnonzero(total - floor >= limit)
    return int(hit[0]) if len(hit) else None


def first_run(low, length):
    counts = np.cumsum(np.r_[0, low.astype(np.int64)])
    hit = np.flatnonzero(counts[length:] - counts[:-length] == length)
    return int(hit[0]) + length - 1 if len(hit) else None


def detections(rules, level, out, low, power, start=0, stop=None, offset=0):
    """Detections from start, each (kind, index, jumped, error in dB); the sums start at zero."""
    stop = len(level) if stop is None else stop
    target = 1024.0 * rules.setpoint
    found = []
    pos = start
    while pos < stop:
        seg = slice(pos, stop)
        candidates = []
        rise = first_cusum(level[seg] - rules.rise_drift, rules.rise_limit)
        fall = first_cusum(rules.fall_drift - level[seg], rules.fall_limit)
        wide = np.flatnonzero(out[seg])
        run = first_run(low[seg], LOW_RUN)
        for kind, index in (("out", int(wide[0]) if len(wide) else None), ("rise", rise), ("fall", fall),
                            ("run", run)):
            if index is not None:
                candidates.append((index, kind))
        if not candidates:
            break
        index, kind = min(candidates)
        index += pos
        if kind == "run":
            end = ((index + offset) // SLOT + 1) * SLOT - 1 - offset
            broken = np.flatnonzero(~low[index + 1:end + 1])
            if len(broken):
                found.append((kind, index, False, 0.0))
                pos = index + 1 + int(broken[0]) + 1
                continue
            first = index - LOW_RUN + 1
            error = 10 * math.log10(target / max(np.mean(power[first:end + 1]), 1e-9))
            found.append((kind, index, True, error))
            pos = end + 1
            continue
        first = index
        if kind == "fall" and low[index]:
            # the low run carries on into the step window
            while first > pos and low[first - 1]:
                first -= 1
        end = ((max(index, first + FAST_MIN - 1) + offset) // SLOT + 1) * SLOT - 1 - offset
        if end >= len(power):
            break
        error = 10 * math.log10(target / max(np.mean(power[first:end + 1]), 1e-9))
        found.append((kind, index, True, error))
        pos = end + 1
    return found


# STUDIES
def steady(args, rng):
    print("Steady signal at the setpoint: detections per sample")
    print(f"{'order':>5} {'sps':>5} {'samples':>10} {'rise':>5} {'fall':>5} {'out':>5} {'run':>5} "
          f"{'jumps':>5} {'rate':>9} {'largest jump':>12}")
    chunk = 2_000_000
    for order in args.orders:
        for sps in args.sps:
            rules = Rules(BUILTIN[order], sps, args.rise_limits, args.fall_limits)
            counts = {"rise": 0, "fall": 0, "out": 0, "run": 0}
            jumps = 0
            largest = 0.0
            done = 0
            while done < args.samples:
                y = shaped(order, sps, chunk, rng)
                level, out, low, power = rules.tests(y)
                for kind, _, jump, error in detections(rules, level, out, low, power):
                    counts[kind] += 1
                    jumps += jump
                    if jump:
                        largest = max(largest, abs(error))
                done += chunk
            events = sum(counts.values())
            rate = f"{events / done:.1e}" if events else f"<{3.0 / done:.0e}"
            print(f"{order:>5} {sps:>5} {done:>10} {counts['rise']:>5} {counts['fall']:>5} {counts['out']:>5} "
                  f"{counts['run']:>5} {jumps:>5} {rate:>9} {largest:>9.1f} dB", flush=True)


def steps(args, rng):
    print("Steps from the setpoint level: samples of the new level up to the detecting one")
    print(f"{'order':>5} {'sps':>5} {'step dB':>7} {'steps':>5} {'found':>5} "
          f"{'median':>6} {'95 %':>5} {'max':>5}")
    before, after = 200, 256
    for order in args.orders:
        for sps in args.sps:
            rules = Rules(BUILTIN[order], sps, args.rise_limits, args.fall_limits)
            y_all = shaped(order, sps, args.steps * (before + after), rng)
            for db in args.step_db:
                gain = 10 ** (db / 20)
                latency = []
                for k in range(args.steps):
                    y = y_all[k * (before + after):(k + 1) * (before + after)].copy()
                    y[before:] *= gain
                    level, out, low, power = rules.tests(y)
                    offset = int(rng.integers(0, SLOT))
                    found = [d for d in detections(rules, level, out, low, power, offset=offset)
                             if d[1] >= before]
                    if found:
                        latency.append(found[0][1] - before + 1)
                text = "-" * 5
                if latency:
                    text = (f"{int(np.median(latency)):>6} {int(np.percentile(latency, 95)):>5} "
                            f"{max(latency):>5}")
                print(f"{order:>5} {sps:>5} {db:>+7.1f} {args.steps:>5} {len(latency):>5} {text}",
                      flush=True)


def excursions(increment):
    """Largest value of each excursion of max(0, U + increment) away from zero."""
    total = np.cumsum(increment)
    sums = total - np.minimum.accumulate(np.minimum(total, 0))
    starts = np.flatnonzero(np.r_[True, sums[:-1] == 0])
    return np.maximum.reduceat(sums, starts)


def tails(args, rng):
    print("Steady signal at the setpoint: excursions of the step sums that reach each threshold, in base powers")
    rise_levels = args.rise_levels
    fall_levels = args.fall_levels
    print(f"{'order':>5} {'sps':>5} {'samples':>10} {'Hu':>3} {'Hd':>3}  U: "
          + " ".join(f"{h:>5}" for h in rise_levels) + "  D: " + " ".join(f"{h:>5}" for h in fall_levels))
    chunk = 2_000_000
    for order in args.orders:
        for sps in args.sps:
            rules = Rules(BUILTIN[order], sps, args.rise_limits, args.fall_limits)
            rise, fall = [], []
            done = 0
            while done < args.samples:
                level, _, _, _ = rules.tests(shaped(order, sps, chunk, rng))
                rise.append(excursions(level - rules.rise_drift) / rules.base)
                fall.append(excursions(rules.fall_drift - level) / rules.base)
                done += chunk
            rise, fall = np.concatenate(rise), np.concatenate(fall)
            print(f"{order:>5} {sps:>5} {done:>10} {rules.rise_limit // rules.base:>3} "
                  f"{rules.fall_limit // rules.base:>3}  U: "
                  + " ".join(f"{int(np.sum(rise >= h)):>5}" for h in rise_levels) + "  D: "
                  + " ".join(f"{int(np.sum(fall >= h)):>5}" for h in fall_levels), flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--orders", type=int, nargs="+", default=[16, 64, 256])
    parser.add_argument("--sps", type=float, nargs="+", default=[2.0, 2.31, 2.67, 3.46, 4.0, 4.6])
    parser.add_argument("--samples", type=float, default=1.6e7, help="steady samples per case")
    parser.add_argument("--steps", type=int, default=400, help="steps per case")
    parser.add_argument("--step-db", type=float, nargs="+", default=[-20, -10, -6, -3, -1.5, 1.5, 3, 5, 6, 10, 20])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--rise-limits", type=int, nargs=3, default=list(RISE_LIMITS),
                        help="Hu of the three bands, in base powers")
    parser.add_argument("--fall-limits", type=int, nargs=3, default=list(FALL_LIMITS),
                        help="Hd of the three bands, in base powers")
    parser.add_argument("--rise-levels", type=int, nargs="+", default=[8, 10, 12, 14, 16, 18, 20],
                        help="levels of U counted by --study tails, in base powers")
    parser.add_argument("--fall-levels", type=int, nargs="+", default=[3, 4, 5, 6, 7, 8],
                        help="levels of D counted by --study tails, in base powers")
    parser.add_argument("--study", choices=["steady", "steps", "both", "tails"], default="both")
    args = parser.parse_args()
    args.samples = int(args.samples)
    rng = np.random.default_rng(args.seed)
    if args.study in ("steps", "both"):
        steps(args, rng)
    if args.study in ("steady", "both"):
        steady(args, rng)
    if args.study == "tails":
        tails(args, rng)
    return 0


if __name__ == "__main__":
    sys.exit(main())

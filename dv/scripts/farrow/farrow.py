#!/usr/bin/env python3
"""Prototype fit, figures and coefficient table of the decimating Farrow interpolator."""

import argparse
import pathlib
import sys
from fractions import Fraction

import numpy as np
from numpy.polynomial.legendre import leggauss
from scipy.optimize import linprog

# FIGURES OF THE REQUIREMENTS
# Frequencies are in output intervals (T/2), so 0.5 is the symbol rate.
CARRIER_OFFSET = 0.12
SPS_MIN = 2.05
SPS_MAX = 4.6
ROLLOFFS = (0.11, 0.15, 0.2, 0.25, 0.3, 0.35, 0.4)
TARGET_ERROR_DB = -45.0
TARGET_REJECTION_DB = 35.0

# CHOSEN FORM
# The widest roll-off has the widest band and the narrowest transition, so a
# fit there holds for every roll-off below it.
LENGTH = 16  # output intervals spanned by the prototype
DEGREE = 4
FIT_ROLLOFF = 0.4
STOP_WEIGHT = 0.2  # stopband error weight against the passband in the fit

# FIXED POINT
COEF_FRAC = 15
U_FRAC = 17
W_FRAC = 15

# 1024-QAM
# Form proposed for the in-band figure at roll-off 0.15, fitted as the release form is
ROLLOFF_1024 = 0.15
TARGET_1024_DB = -53.0
PROPOSED = (20, 5, STOP_WEIGHT)  # length, degree, stop weight
CANDIDATES_1024 = [(16, 5, 0.1), (18, 5, 0.2), (18, 5, 0.3), (20, 4, 0.1), (20, 5, STOP_WEIGHT), (24, 4, 0.1)]

FMAX = 16.0  # images above this frequency are left out of the sums
QUAD = leggauss(200)

# At a ratio p / q in lowest terms the images l and l + p land on the same output
# frequency and add as amplitudes. The fit holds these sums for p up to FIT_P and
# the figures are also taken exactly at every such ratio up to FIGURE_P.
FIT_P = 4
FIGURE_P = 6


def rational_ratios(p_max):
    """Ratios p / q (output intervals per input sample) in range, with p up to p_max."""
    low, high = 2.0 / SPS_MAX, 2.0 / SPS_MIN
    found = set()
    for p in range(1, p_max + 1):
        for q in range(p + 1, int(p / low) + 2):
            if low <= p / q <= high:
                found.add(Fraction(p, q))
    return sorted(found)


def image_classes(ratio):
    """Image indexes l grouped by the output frequency they land on, class 0 holding l = 0."""
    r = float(ratio)
    p = ratio.numerator if isinstance(ratio, Fraction) else 0
    lmax = int(FMAX * r) + 1
    images = range(-lmax, lmax + 1)
    if p == 0:
        return r, [[l] for l in images if l == 0] + [[l] for l in images if l != 0]
    return r, [[l for l in images if l % p == c] for c in range(p)]


def band_edges(rolloff):
    edge = (1.0 + rolloff) / 2.0 + CARRIER_OFFSET  # in Rs
    return edge / 2.0, (2.0 - edge) / 2.0


def basis(length, degree, freqs):
    """Rows give H(f) as a linear map of the piece coefficients c[i][p], h(i + s) = sum c s^p."""
    nodes, weights = QUAD
    s = (nodes + 1.0) / 2.0
    w = weights / 2.0
    cols = np.zeros((len(freqs), (length // 2) * (degree + 1)))
    for i in range(length // 2):
        kernel = np.cos(2.0 * np.pi * np.outer(freqs, i + s)) * w
        for p in range(degree + 1):
            cols[:, i * (degree + 1) + p] = 2.0 * (kernel * s**p).sum(axis=1)
    return cols


def design(length, degree, rolloff=FIT_ROLLOFF, stop_weight=STOP_WEIGHT):
    """Minimax fit of a symmetric, continuous piecewise polynomial prototype."""
    f_pass, f_stop = band_edges(rolloff)
    pass_grid = np.linspace(0.0, f_pass, 120)
    stop_grid = np.arange(f_stop, FMAX, 0.004)
    a_pass = basis(length, degree, pass_grid)
    a_stop = basis(length, degree, stop_grid)
    n = a_pass.shape[1]

    # The first images of the band sit just above the stopband edge and add to
    # the in-band error, so the stopband is weighted tighter above f_stop + 0.04.
    weight = np.where(stop_grid < f_stop + 0.04, 2.0, 1.0) * stop_weight
    ones_p = np.ones((len(pass_grid), 1))
    rows = [
        np.hstack([a_pass, -ones_p]),
        np.hstack([-a_pass, -ones_p]),
        np.hstack([a_stop, -weight[:, None]]),
        np.hstack([-a_stop, -weight[:, None]]),
    ]
    bounds = [np.ones(len(pass_grid)), -np.ones(len(pass_grid)), np.zeros(2 * len(stop_grid))]

    # Images that land together at a ratio p / q: each class sum (less 1 for the
    # signal's own class) stays within the passband bound over sqrt(p).
    for ratio in rational_ratios(FIT_P):
        r, classes = image_classes(ratio)
        limit = np.sqrt(ratio.numerator)
        for members in classes:
            a_class = sum(basis(length, degree, pass_grid - l / r) for l in members)
            target = np.ones(len(pass_grid)) if 0 in members else np.zeros(len(pass_grid))
            rows += [np.hstack([a_class * limit, -ones_p]), np.hstack([-a_class * limit, -ones_p])]
            bounds += [target * limit, -target * limit]
    a_ub = np.vstack(rows)
    b_ub = np.concatenate(bounds)

    # continuity at the knots, zero at both ends
    a_eq = []
    for i in range(length // 2):
        row = np.zeros(n + 1)
        row[i * (degree + 1):(i + 1) * (degree + 1)] = 1.0
        if i + 1 < length // 2:
            row[(i + 1) * (degree + 1)] -= 1.0
        a_eq.append(row)

    cost = np.zeros(n + 1)
    cost[-1] = 1.0
    result = linprog(cost, A_ub=a_ub, b_ub=b_ub, A_eq=np.array(a_eq), b_eq=np.zeros(len(a_eq)),
                     bounds=[(None, None)] * (n + 1), method="highs")
    if not result.success:
        sys.exit(f"prototype fit failed for L={length} P={degree}: {result.message}")
    return result.x[:n].reshape(length // 2, degree + 1)


def response(coef):
    length = 2 * coef.shape[0]
    degree = coef.shape[1] - 1
    grid = np.arange(0.0, FMAX + 0.01, 0.0005)
    values = basis(length, degree, grid) @ coef.ravel()
    return lambda f: np.interp(np.abs(f), grid, values, right=0.0)


def figures(coef, rolloff, ratios):
    """Worst in-band error and worst output of an out-of-band tone, both in dB.

    The ratio grid sums the images as powers. The ratios p / q with p up to
    FIGURE_P are added, with the images of each class summed as amplitudes.
    """
    f_pass, f_stop = band_edges(rolloff)
    h = response(coef)
    worst_error = -np.inf
    worst_leak = -np.inf
    pass_grid = np.linspace(-f_pass, f_pass, 281)
    for ratio in list(ratios) + rational_ratios(FIGURE_P):
        r, classes = image_classes(ratio)
        error = np.zeros_like(pass_grid)
        for members in classes:
            total = sum(h(pass_grid - l / r) for l in members)
            error += (total - (1.0 if 0 in members else 0.0))**2
        worst_error = max(worst_error, 10.0 * np.log10(error.max()))
        nyquist = 0.5 / r
        if nyquist > f_stop:
            stop_grid = np.linspace(f_stop, nyquist, 200)
            leak = sum(sum(h(stop_grid - l / r) for l in members)**2 for members in classes)
            worst_leak = max(worst_leak, 10.0 * np.log10(leak.max()))
    return worst_error, worst_leak


def to_centred(coef):
    """Even and odd coefficients of each piece in u = s - 1/2."""
    pieces = []
    for row in coef:
        poly = np.polynomial.Polynomial(row)
        shifted = poly(np.polynomial.Polynomial([0.5, 1.0]))
        c = np.zeros(coef.shape[1])
        c[:len(shifted.coef)] = shifted.coef
        pieces.append(c)
    return np.array(pieces)


def quantized(coef):
    centred = np.round(to_centred(coef) * 2**COEF_FRAC) / 2**COEF_FRAC
    back = []
    for row in centred:
        poly = np.polynomial.Polynomial(row)(np.polynomial.Polynomial([-0.5, 1.0]))
        c = np.zeros(coef.shape[1])
        c[:len(poly.coef)] = poly.coef
        back.append(c)
    return np.array(back)


def worst(coef, rolloffs, ratios):
    """Worst in-band error and rejection over the roll-offs, with the roll-off of each."""
    per_rolloff = [(rolloff, *figures(coef, rolloff, ratios)) for rolloff in rolloffs]
    error = max(per_rolloff, key=lambda row: row[1])
    leak = max(per_rolloff, key=lambda row: row[2])
    return error[1], error[0], -leak[2], leak[0], per_rolloff


def multipliers(length, degree):
    """Multipliers wider than 8 x 8: 2 L tap products and degree + 1 power and gain
    products per input sample, each multiplier taking one product per cycle of a
    three-cycle beat. The constant products of the pieces are not counted."""
    return -(-2 * length // 3) + -(-(degree + 1) // 3)


def study_1024(ratios, release_error):
    length, degree, stop_weight = PROPOSED
    print()
    print(f"For 1024-QAM: in-band error at roll-off {ROLLOFF_1024} over {SPS_MIN} to {SPS_MAX} samples per symbol, "
          f"about {TARGET_1024_DB:.0f} dB")
    print(f"Release form L={LENGTH} P={DEGREE}: {release_error:.1f} dB, "
          f"{'meets' if release_error <= TARGET_1024_DB else 'misses'} it")
    print(f"{'length':>6} {'degree':>6} {'stop weight':>11} {'0.15 dB':>8} {'0.4 dB':>7} {'rejection dB':>13} "
          f"{'multipliers':>11}")
    for cand_length, cand_degree, cand_weight in CANDIDATES_1024:
        coef = quantized(design(cand_length, cand_degree, stop_weight=cand_weight))
        error_15, _ = figures(coef, ROLLOFF_1024, ratios)
        error_40, leak_40 = figures(coef, FIT_ROLLOFF, ratios)
        mark = "  proposed" if (cand_length, cand_degree, cand_weight) == PROPOSED else ""
        print(f"{cand_length:>6} {cand_degree:>6} {cand_weight:>11} {error_15:>8.1f} {error_40:>7.1f} "
              f"{-leak_40:>13.1f} {multipliers(cand_length, cand_degree):>11}{mark}")

    coef = quantized(design(length, degree, stop_weight=stop_weight))
    print()
    print(f"Proposed L={length} P={degree}, stop weight {stop_weight}, {COEF_FRAC}-bit table, by roll-off")
    print(f"{'roll-off':>8} {'in-band dB':>11} {'rejection dB':>13}")
    error, error_at, rejection, rejection_at, rows = worst(coef, ROLLOFFS, ratios)
    for rolloff, row_error, row_leak in rows:
        print(f"{rolloff:>8} {row_error:>11.1f} {-row_leak:>13.1f}")
    error_15 = dict((row[0], row[1]) for row in rows)[ROLLOFF_1024]
    met = error_15 <= TARGET_1024_DB and error <= TARGET_ERROR_DB and rejection >= TARGET_REJECTION_DB
    print()
    print(f"Proposed form: {error_15:.1f} dB at roll-off {ROLLOFF_1024} (about {TARGET_1024_DB:.0f}), worst case "
          f"{error:.1f} dB at roll-off {error_at} and rejection {rejection:.1f} dB at roll-off {rejection_at} "
          f"(targets {TARGET_ERROR_DB:.0f} and {TARGET_REJECTION_DB:.0f}), {multipliers(length, degree)} multipliers "
          f"against {multipliers(LENGTH, DEGREE)}, {'met' if met else 'MISSED'}")
    return met


def study(_args):
    ratios = 2.0 / np.linspace(SPS_MIN, SPS_MAX, 120)
    edges = (min(ROLLOFFS), max(ROLLOFFS))
    print(f"Decimating Farrow prototypes fitted at roll-off {FIT_ROLLOFF}, worst case over roll-off "
          f"{edges[0]} and {edges[1]} and over {SPS_MIN} to {SPS_MAX} input samples per symbol")
    print(f"{'length':>6} {'degree':>6} {'in-band dB':>11} {'rejection dB':>13}")
    for length, degree in [(10, 4), (12, 4), (14, 4), (16, 3), (16, 4), (16, 5), (18, 4)]:
        error, _, rejection, _, _ = worst(design(length, degree), edges, ratios)
        mark = "  chosen" if (length, degree) == (LENGTH, DEGREE) else ""
        print(f"{length:>6} {degree:>6} {error:>11.1f} {rejection:>13.1f}{mark}")

    coef = design(LENGTH, DEGREE)
    print()
    print(f"Chosen L={LENGTH} P={DEGREE}, {COEF_FRAC}-bit table, by roll-off")
    print(f"{'roll-off':>8} {'in-band dB':>11} {'rejection dB':>13}")
    error, error_at, rejection, rejection_at, rows = worst(quantized(coef), ROLLOFFS, ratios)
    for rolloff, row_error, row_leak in rows:
        print(f"{rolloff:>8} {row_error:>11.1f} {-row_leak:>13.1f}")
    met = error <= TARGET_ERROR_DB and rejection >= TARGET_REJECTION_DB
    print()
    print(f"Worst case over roll-off {edges[0]} to {edges[1]} and {SPS_MIN} to {SPS_MAX} samples per symbol: "
          f"in-band error {error:.1f} dB at roll-off {error_at} (target {TARGET_ERROR_DB:.0f}), "
          f"rejection {rejection:.1f} dB at roll-off {rejection_at} (target {TARGET_REJECTION_DB:.0f}), "
          f"{'met' if met else 'MISSED'}")
    release_15 = dict((row[0], row[1]) for row in rows)[ROLLOFF_1024]
    met_1024 = study_1024(ratios, release_15)
    return 0 if met and met_1024 else 1


def table(args):
    coef = design(LENGTH, DEGREE)
    centred = np.round(to_centred(coef) * 2**COEF_FRAC).astype(int)
    pieces = LENGTH // 2
    lines = [
        "// Farrow prototype coefficients, written by dv/scripts/farrow/farrow.py table.",
        "package dh_interp_coef_pkg;",
        "",
        f"  localparam int TAPS = {LENGTH};",
        f"  localparam int PIECES = {pieces};",
        f"  localparam int COEF_FRAC = {COEF_FRAC};",
        f"  localparam int U_FRAC = {U_FRAC};",
        f"  localparam int W_FRAC = {W_FRAC};",
        "",
        f"  // Piece i covers |t| from i to i + 1 output intervals, as c0 + c1 u + .. + c{DEGREE} u^{DEGREE}",
        "  // with u = |t| - i - 1/2, scaled by 2^COEF_FRAC.",
    ]
    for p in range(DEGREE + 1):
        values = ", ".join(f"{v}" for v in centred[:, p])
        lines.append(f"  localparam int C{p}[PIECES] = '{{{values}}};")
    lines += ["", "endpackage", ""]
    out = pathlib.Path(args.out)
    out.write_text("\n".join(lines))
    print(f"wrote {out}")
    return 0


def prototype_float():
    """Float prototype h(t) for the testbench model."""
    coef = design(LENGTH, DEGREE)

    def h(t):
        t = np.abs(np.asarray(t, dtype=float))
        piece = np.floor(t).astype(int)
        s = t - piece
        out = np.zeros_like(t)
        inside = piece < LENGTH // 2
        for i in range(LENGTH // 2):
            sel = inside & (piece == i)
            out[sel] = np.polynomial.polynomial.polyval(s[sel], coef[i])
        return out

    return h


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    sub.add_parser("study", help="figures of the candidate lengths and degrees").set_defaults(run=study)
    p_table = sub.add_parser("table", help="write the coefficient package")
    p_table.add_argument("--out", default="rtl/interp/dh_interp_coef_pkg.sv")
    p_table.set_defaults(run=table)
    args = parser.parse_args()
    return args.run(args)


if __name__ == "__main__":
    sys.exit(main())

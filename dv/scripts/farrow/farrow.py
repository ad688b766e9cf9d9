#!/usr/bin/env python3
"""Prototype fit, figures and coefficient table of the decimating Farrow interpolator."""

import argparse
import pathlib
import sys

import numpy as np
from numpy.polynomial.legendre import leggauss
from scipy.optimize import linprog

# FIGURES OF THE REQUIREMENTS
# Frequencies are in output intervals (T/2), so 0.5 is the symbol rate.
CARRIER_OFFSET = 0.12
SPS_MIN = 2.05
SPS_MAX = 4.6

# CHOSEN FORM
LENGTH = 10  # output intervals spanned by the prototype
DEGREE = 4
STOP_WEIGHT = 0.6  # stopband error weight against the passband in the fit

# FIXED POINT
COEF_FRAC = 15
U_FRAC = 17
W_FRAC = 15

FMAX = 16.0  # images above this frequency are left out of the sums
QUAD = leggauss(200)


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


def design(length, degree, rolloff=0.15, stop_weight=STOP_WEIGHT):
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
    a_ub = np.vstack([
        np.hstack([a_pass, -ones_p]),
        np.hstack([-a_pass, -ones_p]),
        np.hstack([a_stop, -weight[:, None]]),
        np.hstack([-a_stop, -weight[:, None]]),
    ])
    b_ub = np.concatenate([np.ones(len(pass_grid)), -np.ones(len(pass_grid)),
                           np.zeros(2 * len(stop_grid))])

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
    """Worst in-band error and worst output of an out-of-band tone, both in dB."""
    f_pass, f_stop = band_edges(rolloff)
    h = response(coef)
    worst_error = -np.inf
    worst_leak = -np.inf
    pass_grid = np.linspace(-f_pass, f_pass, 281)
    for r in ratios:
        lmax = int(FMAX * r) + 1
        images = [l for l in range(-lmax, lmax + 1) if l != 0]
        error = (h(pass_grid) - 1.0)**2 + sum(h(pass_grid - l / r)**2 for l in images)
        worst_error = max(worst_error, 10.0 * np.log10(error.max()))
        nyquist = 0.5 / r
        if nyquist > f_stop:
            stop_grid = np.linspace(f_stop, nyquist, 200)
            leak = sum(h(stop_grid - l / r)**2 for l in range(-lmax, lmax + 1))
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


def study(_args):
    ratios = 2.0 / np.linspace(SPS_MIN, SPS_MAX, 120)
    print("Decimating Farrow prototypes, worst case over 2.05 to 4.6 input samples per symbol")
    print(f"{'length':>6} {'degree':>6} {'in-band dB':>11} {'rejection dB':>13}")
    for length, degree in [(6, 5), (8, 4), (8, 5), (10, 3), (10, 4), (10, 5), (12, 4)]:
        coef = design(length, degree)
        error, leak = figures(coef, 0.15, ratios)
        mark = "  chosen" if (length, degree) == (LENGTH, DEGREE) else ""
        print(f"{length:>6} {degree:>6} {error:>11.1f} {-leak:>13.1f}{mark}")

    coef = design(LENGTH, DEGREE)
    print()
    print(f"Chosen L={LENGTH} P={DEGREE}, roll-off 0.15 fit, {COEF_FRAC}-bit table")
    print(f"{'roll-off':>8} {'coefficients':>13} {'in-band dB':>11} {'rejection dB':>13}")
    for rolloff in (0.15, 0.4):
        for name, c in (("float", coef), ("table", quantized(coef))):
            error, leak = figures(c, rolloff, ratios)
            print(f"{rolloff:>8} {name:>13} {error:>11.1f} {-leak:>13.1f}")
    return 0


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
        "  // Piece i covers |t| from i to i + 1 output intervals, as c0 + c1 u + .. + c4 u^4",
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

#!/usr/bin/env python3
"""Write a square-root raised-cosine coefficient set at two samples per symbol."""
import argparse

import numpy as np
from scipy import signal


def srrc(rolloff, taps, per_symbol=2):
    """Unit-energy-per-symbol SRRC taps, built from the raised-cosine spectrum by SciPy."""
    points = 4096
    freq = np.fft.rfftfreq(points, d=1.0 / per_symbol)
    low, high = (1 - rolloff) / 2, (1 + rolloff) / 2
    spectrum = np.where(freq <= low, 1.0, 0.0)
    edge = (freq > low) & (freq < high)
    spectrum[edge] = 0.5 * (1 + np.cos(np.pi / rolloff * (freq[edge] - low)))
    response = np.fft.fftshift(np.fft.irfft(np.sqrt(spectrum), points))
    centre = points // 2
    half = (taps - 1) // 2
    h = response[centre - half:centre + half + 1]
    h = h * signal.windows.boxcar(taps)
    return h * np.sqrt(per_symbol / np.sum(h * h))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rolloff", type=float, default=0.15)
    parser.add_argument("--taps", type=int, default=41)
    parser.add_argument("--frac-bits", type=int, default=14, help="fraction bits of the stored coefficient")
    parser.add_argument("--peak", type=float, default=0.0, help="scale so the centre tap is this value (0: unit energy)")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    h = srrc(args.rolloff, args.taps)
    if args.peak:
        h = h * args.peak / h[len(h) // 2]
    unique = h[:(args.taps + 1) // 2]
    values = np.round(unique * (1 << args.frac_bits)).astype(int)
    with open(args.out, "w") as handle:
        handle.write(f"# SRRC roll-off {args.rolloff}, {args.taps} taps folded, Q{args.frac_bits}, outer tap first\n")
        for value in values:
            handle.write(f"{value}\n")


if __name__ == "__main__":
    main()

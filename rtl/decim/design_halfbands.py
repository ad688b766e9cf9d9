#!/usr/bin/env python3
import numpy as np
import scipy.signal as signal

FRACTION_BITS = 16
GRID = 40001

# Passband edge: half the bandwidth at roll-off 0.4 plus a 12% carrier offset
# (0.82 Rs) at the top symbol rate of the band, 3.48 MBaud for D = 2 and
# 1.951 MBaud (4 Msps over 2.05 samples per symbol) for D = 4.
STAGES = [
    ("HB1", 6, 2.85e6, 16e6),
    ("HB2", 8, 1.951e6 * 0.82, 8e6),
]


def design(pairs, edge):
    # Type II prototype of length 2K over [0, 2 edge]; the halfband is its
    # upsampled copy plus the centre tap, both halved.
    prototype = signal.remez(2 * pairs, [0, 2 * edge, 0.5, 0.5], [1, 0], fs=1.0)
    quantized = np.round(prototype[pairs:] / 2 * (1 << FRACTION_BITS)).astype(int)
    quantized[0] += (1 << (FRACTION_BITS - 2)) - quantized.sum()  # DC gain exactly 1
    return quantized


def taps(coefficients):
    pairs = len(coefficients)
    response = np.zeros(4 * pairs - 1)
    centre = 2 * pairs - 1
    response[centre] = 0.5
    for k, value in enumerate(coefficients, start=1):
        response[centre + 2 * k - 1] = response[centre - 2 * k + 1] = value / (1 << FRACTION_BITS)
    return response


for name, pairs, edge_hz, rate in STAGES:
    edge = edge_hz / rate
    coefficients = design(pairs, edge)
    frequency = np.linspace(0, 0.5, GRID)
    _, response = signal.freqz(taps(coefficients), worN=frequency, fs=1.0)
    passband = np.abs(response[frequency <= edge])
    stopband = np.abs(response[frequency >= 0.5 - edge])
    deviation = np.abs(passband - 1).max()
    print(f"{name}: {4 * pairs - 1} taps, pair coefficients {[int(c) for c in coefficients]}")
    print(f"  passband to {edge_hz / 1e6:.3f} MHz, peak deviation {deviation:.5f} "
          f"({20 * np.log10(1 + deviation):.4f} dB)")
    print(f"  rejection from {(rate / 2 - edge_hz) / 1e6:.3f} MHz: "
          f"{-20 * np.log10(stopband.max()):.1f} dB, sum of |taps| {np.abs(taps(coefficients)).sum():.4f}")

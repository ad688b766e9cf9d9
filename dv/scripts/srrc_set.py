#!/usr/bin/env python3
"""Write a 41-tap SRRC coefficient set at T/2 as the matched filter's 21 words."""
import argparse

import numpy as np
from scipy import fft

TAPS = 41
POINTS = 1 << 14


def srrc_taps(rolloff):
    """Taps sampled at T/2 from the square root of the raised-cosine spectrum, by inverse FFT."""
    per_symbol = 2
    freq = fft.rfftfreq(POINTS, d=1.0 / per_symbol)
    low, high = (1 - rolloff) / 2, (1 + rolloff) / 2
    spectrum = np.where(freq <= low, 1.0, 0.0)
    edge = (freq > low) & (freq < high)
    spectrum[edge] = 0.5 * (1 + np.cos(np.pi / rolloff * (freq[edge] - low)))
    response = fft.fftshift(fft.irfft(np.sqrt(spectrum), POINTS))
    centre = POINTS // 2
    half = TAPS // 2
    return response[centre - half:centre + half + 1]


def coefficient_set(rolloff):
    """21 distinct taps, outer first, scaled to a DC gain of 1 with 2^15 = 1.0."""
    taps = srrc_taps(rolloff)
    return np.round(taps / taps.sum() * 32768).astype(int)[:TAPS // 2 + 1]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rolloff", type=float, default=0.15)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    words = coefficient_set(args.rolloff)
    with open(args.out, "w") as handle:
        for word in words:
            handle.write(f"{word}\n")


if __name__ == "__main__":
    main()

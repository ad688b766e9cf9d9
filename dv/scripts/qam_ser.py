#!/usr/bin/env python3
"""Theoretical QAM symbol error rate in AWGN, and the Es/N0 at which it reaches a target."""
import argparse

import numpy as np
from scipy import optimize, special


def q_function(x):
    return 0.5 * special.erfc(x / np.sqrt(2))


def ser_square(order, es_n0):
    """Exact SER of square M-QAM with Gray-free decisions."""
    side = np.sqrt(order)
    p = 2 * (1 - 1 / side) * q_function(np.sqrt(3 * es_n0 / (order - 1)))
    return 1 - (1 - p) ** 2


def ser_cross(order, es_n0):
    """Nearest-neighbour estimate for 32- and 128-QAM from their mean energy and neighbour count."""
    energy = {32: 20.0, 128: 82.0}[order]
    neighbours = {32: 3.25, 128: 3.625}[order]
    return neighbours * q_function(np.sqrt(2 * es_n0 / energy))


def ser(order, es_n0_db):
    es_n0 = 10 ** (es_n0_db / 10)
    return ser_square(order, es_n0) if order in (16, 64, 256, 1024) else ser_cross(order, es_n0)


def es_n0_for(order, target):
    return optimize.brentq(lambda db: np.log(max(ser(order, db), 1e-300)) - np.log(target), 0.0, 45.0)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--order", type=int, required=True)
    parser.add_argument("--ser", type=float, help="print the Es/N0 in dB that gives this SER")
    parser.add_argument("--es-n0", type=float, help="print the SER at this Es/N0 in dB")
    args = parser.parse_args()
    if args.ser:
        print(f"{es_n0_for(args.order, args.ser):.3f}")
    if args.es_n0 is not None:
        print(f"{ser(args.order, args.es_n0):.4e}")


if __name__ == "__main__":
    main()

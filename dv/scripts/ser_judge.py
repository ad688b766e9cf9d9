#!/usr/bin/env python3
"""Pooled symbol error rate of each order from a run's log, with its 95% interval, judged against a limit."""
import argparse
import re
import sys

from scipy import stats

import qam_ser

LINE = re.compile(r"channel (\d+): (\d+) symbol errors in (\d+) symbols")


def interval(errors, symbols, level=0.95):
    """Clopper-Pearson interval of an error rate."""
    tail = (1 - level) / 2
    low = stats.beta.ppf(tail, errors, symbols - errors + 1) if errors > 0 else 0.0
    high = stats.beta.ppf(1 - tail, errors + 1, symbols - errors) if errors < symbols else 1.0
    return low, high


def loss_db(order, es_n0_db, rate):
    """Es/N0 beyond theory that the measured rate costs, in dB."""
    return es_n0_db - qam_ser.es_n0_for(order, rate) if rate > 0 else float("-inf")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--log", required=True)
    parser.add_argument("--group", action="append", required=True,
                        help="ORDER:ES_N0_DB:FIRST_CHANNEL:LAST_CHANNEL, once per order")
    parser.add_argument("--limit", type=float, default=1e-3)
    parser.add_argument("--min-errors", type=int, default=100,
                        help="errors that theory predicts over the symbols counted, at least")
    args = parser.parse_args()

    counts = {}
    with open(args.log) as log:
        for line in log:
            match = LINE.search(line)
            if match:
                counts[int(match.group(1))] = (int(match.group(2)), int(match.group(3)))

    failed = False
    for group in args.group:
        order, es_n0, first, last = group.split(":")
        order, es_n0, first, last = int(order), float(es_n0), int(first), int(last)
        missing = [c for c in range(first, last + 1) if c not in counts]
        if missing:
            print(f"{order}-QAM: no symbol count in the log for channels {missing}")
            failed = True
            continue
        for chan in range(first, last + 1):
            errors, symbols = counts[chan]
            low, high = interval(errors, symbols)
            print(f"{order}-QAM channel {chan}: {errors} errors in {symbols} symbols, "
                  f"SER {errors / symbols:.2e} (95% interval {low:.2e} to {high:.2e})")
        errors = sum(counts[c][0] for c in range(first, last + 1))
        symbols = sum(counts[c][1] for c in range(first, last + 1))
        rate = errors / symbols
        low, high = interval(errors, symbols)
        theory = qam_ser.ser(order, es_n0)
        print(f"{order}-QAM pooled: {errors} errors in {symbols} symbols at Es/N0 {es_n0:.2f} dB, "
              f"SER {rate:.2e} (95% interval {low:.2e} to {high:.2e}), theory {theory:.2e}, "
              f"{symbols * theory:.0f} errors expected from theory")
        print(f"{order}-QAM pooled: loss against theory {loss_db(order, es_n0, rate):+.2f} dB "
              f"(95% interval {loss_db(order, es_n0, low):+.2f} to {loss_db(order, es_n0, high):+.2f} dB)")
        if symbols * theory < args.min_errors:
            print(f"{order}-QAM: too few symbols, theory expects fewer than {args.min_errors} errors")
            failed = True
        elif low > args.limit:
            print(f"{order}-QAM: SER above {args.limit:.0e}, the whole interval lies above it")
            failed = True
        elif high > args.limit:
            print(f"{order}-QAM: not decided, the interval contains {args.limit:.0e}")
            failed = True
        else:
            print(f"{order}-QAM: SER below {args.limit:.0e}, the whole interval lies below it")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

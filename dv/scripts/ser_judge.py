#!/usr/bin/env python3
"""Symbol error rates from a run's log with their 95% intervals: pooled per order against a limit, the
distance from theory at 1e-3 from the Es/N0 points of a closed-loop run, or the model's float-receiver
points against theory."""
import argparse
import re
import sys

import numpy as np
from scipy import stats

import qam_ser

LINE = re.compile(r"channel (\d+): (\d+) symbol errors in (\d+) symbols")
POINT = re.compile(r"(\d+)-QAM at Es/N0 [-\d.]+ dB \(theory for 1e-3 ([-+][\d.]+) dB\): (\d+) symbol errors in (\d+) symbols")


def interval(errors, symbols, level=0.95):
    """Clopper-Pearson interval of an error rate."""
    tail = (1 - level) / 2
    low = stats.beta.ppf(tail, errors, symbols - errors + 1) if errors > 0 else 0.0
    high = stats.beta.ppf(1 - tail, errors + 1, symbols - errors) if errors < symbols else 1.0
    return low, high


def loss_db(order, es_n0_db, rate):
    """Es/N0 beyond theory that the measured rate costs, in dB."""
    return es_n0_db - qam_ser.es_n0_for(order, rate) if rate > 0 else float("-inf")


def distance_at(order, points, target):
    """Distance from theory at the target SER, interpolated on log SER between the two points around it.

    Each point is (Es/N0 in dB, SER). The distance of a point is its Es/N0 less the Es/N0 at which theory
    gives its SER, so the curvature of the theoretical curve between the points drops out."""
    (es_a, ser_a), (es_b, ser_b) = points
    if not 0 < ser_a < ser_b:
        return float("nan")
    loss_a = loss_db(order, es_a, ser_a)
    loss_b = loss_db(order, es_b, ser_b)
    share = (np.log(target) - np.log(ser_a)) / (np.log(ser_b) - np.log(ser_a))
    return loss_a + share * (loss_b - loss_a)


def judge_points(log_name, order, theory, limit_db, min_errors, target=1e-3):
    """Distance from theory at the target SER with a 95% interval, from the Es/N0 points of one run.

    The interval takes every corner of the two points' Clopper-Pearson intervals at the level sqrt(0.95),
    so it holds the distance with at least 95% confidence under the interpolation."""
    points = []
    with open(log_name) as log:
        text = log.read()
    for match in POINT.finditer(text):
        if int(match.group(1)) == order:
            points.append((theory + float(match.group(2)), int(match.group(3)), int(match.group(4))))
    if len(points) < 2:
        print(f"{order}-QAM: {len(points)} Es/N0 points in the log, two or more needed")
        return False
    if "TEST PASSED" not in text:
        print(f"{order}-QAM: the run did not pass, so its points are not judged")
        return False

    points.sort(reverse=True)
    level = np.sqrt(0.95)
    good = True
    for es, errors, symbols in points:
        low, high = interval(errors, symbols, level)
        print(f"{order}-QAM at {es:.3f} dB ({es - theory:+.1f} dB): {errors} errors in {symbols} symbols, "
              f"SER {errors / symbols:.3e} ({level:.4f} interval {low:.3e} to {high:.3e}), "
              f"{loss_db(order, es, errors / symbols):+.3f} dB from theory "
              f"({loss_db(order, es, low):+.3f} to {loss_db(order, es, high):+.3f} dB)")
        if errors < min_errors:
            print(f"{order}-QAM at {es:.3f} dB: {errors} errors, fewer than {min_errors}")
            good = False

    rates = [errors / symbols for _, errors, symbols in points]
    k = 0
    while k + 2 < len(points) and rates[k + 1] < target:
        k += 1
    pair = points[k:k + 2]
    bounds = [interval(errors, symbols, level) for _, errors, symbols in pair]
    middle = distance_at(order, [(pair[0][0], rates[k]), (pair[1][0], rates[k + 1])], target)
    corners = [distance_at(order, [(pair[0][0], a), (pair[1][0], b)], target)
               for a in bounds[0] for b in bounds[1]]
    low, high = min(corners), max(corners)
    bracketed = rates[k] <= target <= rates[k + 1]
    print(f"{order}-QAM: SER {target:.0e} {'between' if bracketed else 'outside'} the points at "
          f"{pair[0][0]:.3f} and {pair[1][0]:.3f} dB, {middle:+.3f} dB from theory "
          f"(95% interval {low:+.3f} to {high:+.3f} dB)")
    if not bracketed:
        print(f"{order}-QAM: the points do not bracket {target:.0e}, so the distance is extrapolated")
        good = False
    if np.isnan(low) or np.isnan(high) or low < -limit_db or high > limit_db:
        print(f"{order}-QAM: the 95% interval is not inside +-{limit_db} dB of theory")
        good = False
    else:
        print(f"{order}-QAM: the 95% interval lies inside +-{limit_db} dB of theory")
    return good


MODEL = re.compile(r"(\d+)-QAM float receiver at Es/N0 ([-\d.]+) dB: (\d+) symbol errors in (\d+) symbols")


def judge_model(log_name, order, limit_db, min_errors, points_needed=3):
    """Each Es/N0 point of the model's float receiver against theory: its 95% interval of the distance from
    theory must lie inside +-limit_db."""
    with open(log_name) as log:
        text = log.read()
    points = [(float(m.group(2)), int(m.group(3)), int(m.group(4)))
              for m in MODEL.finditer(text) if int(m.group(1)) == order]
    good = True
    if len(points) < points_needed:
        print(f"{order}-QAM: {len(points)} float-receiver points in the log, {points_needed} needed")
        good = False
    if "PASSED" not in text:
        print(f"{order}-QAM: the model check did not pass")
        good = False
    for es, errors, symbols in points:
        rate = errors / symbols
        low, high = interval(errors, symbols)
        theory = qam_ser.ser(order, es)
        loss_low, loss_high = loss_db(order, es, low), loss_db(order, es, high)
        print(f"{order}-QAM at {es:.3f} dB: {errors} errors in {symbols} symbols, SER {rate:.4e} "
              f"(95% interval {low:.4e} to {high:.4e}), theory {theory:.4e}, "
              f"{loss_db(order, es, rate):+.3f} dB from theory ({loss_low:+.3f} to {loss_high:+.3f} dB)")
        if errors < min_errors:
            print(f"{order}-QAM at {es:.3f} dB: {errors} errors, fewer than {min_errors}")
            good = False
        if not -limit_db <= loss_low <= loss_high <= limit_db:
            print(f"{order}-QAM at {es:.3f} dB: the 95% interval is not inside +-{limit_db} dB of theory")
            good = False
    rates = [errors / symbols for _, errors, symbols in points]
    if points and not min(rates) <= 1e-3 <= max(rates):
        print(f"{order}-QAM: the points do not bracket 1e-3")
        good = False
    return good


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--log", required=True)
    parser.add_argument("--group", action="append",
                        help="ORDER:ES_N0_DB:FIRST_CHANNEL:LAST_CHANNEL, once per order")
    parser.add_argument("--points", metavar="ORDER:THEORY_DB",
                        help="judge the Es/N0 points of a closed-loop run of one order, given the "
                             "theoretical Es/N0 of 1e-3")
    parser.add_argument("--model", type=int, metavar="ORDER",
                        help="judge the Es/N0 points of the model's float receiver of one order")
    parser.add_argument("--expect-db", type=float,
                        help="with --model, the Es/N0 of 1e-3 that the specification states, to one decimal")
    parser.add_argument("--limit", type=float, default=1e-3)
    parser.add_argument("--limit-db", type=float, default=0.5,
                        help="largest distance from theory that the interval of --points may reach")
    parser.add_argument("--min-errors", type=int, default=100,
                        help="errors that theory predicts over the symbols counted, at least; "
                             "with --points, errors counted at each point, at least")
    args = parser.parse_args()
    if sum(map(bool, (args.group, args.points, args.model))) != 1:
        parser.error("give one of --group, --points and --model")

    if args.model:
        good = judge_model(args.log, args.model, args.limit_db, args.min_errors)
        if args.expect_db is not None:
            theory = qam_ser.es_n0_for(args.model, 1e-3)
            same = round(theory, 1) == args.expect_db
            print(f"{args.model}-QAM: theory reaches 1e-3 at {theory:.3f} dB Es/N0, "
                  f"{'as' if same else 'not as'} the specification's {args.expect_db} dB")
            good = good and same
        return 0 if good else 1

    if args.points:
        order, theory = args.points.split(":")
        return 0 if judge_points(args.log, int(order), float(theory), args.limit_db, args.min_errors) else 1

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

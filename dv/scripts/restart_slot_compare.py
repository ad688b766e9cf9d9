#!/usr/bin/env python3
"""Compares the other channels of the restart run with the control run.

Each dump holds one value a line, led by the channel and, for probe values,
the point. Values are compared in order per channel and point, up to the
shorter of the two runs, and every channel and point must have some values.
"""
import argparse
import sys
from collections import defaultdict

POINTS = ["scheduler", "decimator", "AGC", "interpolator", "derotator", "matched filter", "decision"]


def read(path, with_point):
    values = defaultdict(list)
    with open(path) as dump:
        for line in dump:
            fields = line.split()
            key = (int(fields[0]), int(fields[1])) if with_point else (int(fields[0]), -1)
            values[key].append(" ".join(fields[2:] if with_point else fields[1:]))
    return values


def compare(name, control, run, minimum):
    failures = 0
    for key in sorted(set(control) | set(run)):
        a, b = control.get(key, []), run.get(key, [])
        common = min(len(a), len(b))
        differ = next((i for i in range(common) if a[i] != b[i]), None)
        label = f"channel {key[0]}" + (f" {POINTS[key[1]]}" if key[1] >= 0 else "")
        print(f"{name}: {label}: {common} compared (control {len(a)}, restart run {len(b)}), "
              + ("equal" if differ is None else f"first difference at {differ}"))
        if differ is not None or common < minimum:
            failures += 1
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--control", required=True, help="folder of the control run")
    parser.add_argument("--run", required=True, help="folder of the restart run")
    parser.add_argument("--channels", type=int, default=8)
    parser.add_argument("--subject", type=int, required=True)
    args = parser.parse_args()

    failures = 0
    probe_control = read(f"{args.control}/path_dump.txt", True)
    probe_run = read(f"{args.run}/path_dump.txt", True)
    packets_control = read(f"{args.control}/packets.txt", False)
    packets_run = read(f"{args.run}/packets.txt", False)
    for dump in (packets_control, packets_run):
        dump.pop((args.subject, -1), None)
    expected = {(c, p) for c in range(args.channels) if c != args.subject for p in range(len(POINTS))}
    missing = expected - (set(probe_control) & set(probe_run))
    for key in sorted(missing):
        print(f"probe: channel {key[0]} {POINTS[key[1]]}: no values in one of the runs")
    failures += len(missing)
    if set(probe_control) - expected or set(probe_run) - expected:
        print(f"probe: values of channel {args.subject} were written")
        failures += 1
    for c in range(args.channels):
        if c != args.subject and not (packets_control.get((c, -1)) and packets_run.get((c, -1))):
            print(f"packets: channel {c}: none in one of the runs")
            failures += 1
    failures += compare("probe", probe_control, probe_run, 100)
    failures += compare("packets", packets_control, packets_run, 1)
    print(f"{failures} failed comparisons")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

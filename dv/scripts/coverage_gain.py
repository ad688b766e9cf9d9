#!/usr/bin/env python3
"""RTL lines, branches and cover bins that each run's coverage file hits and a base merge misses."""

import argparse
import os
import sys
from collections import defaultdict

from coverage_report import fail, parse, tally

KINDS = ("lines", "branches", "bins")


def load(path, root, sources):
    """Counts of one coverage file by kind, merged over instances, in the terms of make coverage."""
    counts = tally(parse(path), root, sources)
    kinds = {"lines": counts.line_hits, "branches": counts.branch, "bins": counts.bins}
    if not any(kinds.values()):
        fail(f"no points in {path}")
    return kinds


def named(text):
    name, sep, path = text.partition("=")
    if not sep or not os.path.isfile(path):
        fail(f"no coverage file for {text}")
    return name, path


def label(kind, key):
    if kind == "lines":
        return f"rtl/{key[0]}:{key[1]} line"
    if kind == "branches":
        return f"rtl/{key[0]}:{key[1]}:{key[2]} {key[3]}"
    return f"{key} bin"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--base", help="merged coverage file of the coverage target; without it the base is "
                                           "the runs of --keep alone, a subset, so a point reported as missed may "
                                           "still be hit by the full set, and one reported as hit is")
    parser.add_argument("--keep", action="append", default=[],
                        help="NAME=FILE, a run that stays in CI outside the coverage target, added to the base")
    parser.add_argument("--root", required=True, help="repository root")
    parser.add_argument("runs", nargs="+", help="NAME=FILE, one coverage file per run")
    args = parser.parse_args()

    sources = {}
    if not args.base and not args.keep:
        fail("no base: give --base, --keep or both")
    if args.base and not os.path.isfile(args.base):
        fail(f"no coverage file {args.base}")
    base = {kind: defaultdict(int) for kind in KINDS}
    if args.base:
        for kind, counts in load(args.base, args.root, sources).items():
            base[kind].update(counts)

    # A file whose points the base lacks comes from another build
    def check_build(name, kinds):
        for kind in KINDS:
            if not set(kinds[kind]) <= set(base[kind]):
                fail(f"{name}: {kind} that the base lacks, so the files come from different builds")

    for run in args.keep:
        name, path = named(run)
        kinds = load(path, args.root, sources)
        if args.base:
            check_build(name, kinds)
        for kind in KINDS:
            for key, count in kinds[kind].items():
                base[kind][key] += count
    print(f"base{' merge' if args.base else ''} with {len(args.keep)} runs kept: " + ", ".join(
        f"{sum(1 for c in base[kind].values() if c)} of {len(base[kind])} {kind}" for kind in KINDS))

    adding = 0
    for run in args.runs:
        name, path = named(run)
        kinds = load(path, args.root, sources)
        check_build(name, kinds)
        new = {kind: sorted(key for key, count in kinds[kind].items() if count and not base[kind].get(key))
               for kind in KINDS}
        adding += any(new.values())
        print(f"{name}: " + ", ".join(f"{len(new[kind])} {kind}" for kind in KINDS) + " that the base misses")
        for kind in KINDS:
            for key in new[kind]:
                print(f"  {label(kind, key)}")
    print(f"{adding} of {len(args.runs)} runs add a point")


if __name__ == "__main__":
    sys.exit(main())

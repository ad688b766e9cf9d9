#!/usr/bin/env python3
"""RTL line and branch points and cover bins that each run's coverage file hits and a base merge misses."""

import argparse
import os
import sys
from collections import defaultdict

from coverage_report import RTL_PATH, excluded_lines, fail, parse, source_lines


def hits(path, root, excluded):
    """Points of one coverage file, merged over instances, with their counts."""
    counts = defaultdict(int)
    for fields, count in parse(path):
        page = fields["page"]
        if page.startswith(("v_line", "v_branch")):
            match = RTL_PATH.search(os.path.normpath(fields["f"]))
            if not match:
                continue
            relative = match.group(1)
            if relative not in excluded:
                source = os.path.join(root, "rtl", relative)
                if not os.path.isfile(source):
                    fail(f"coverage point in {relative}, which is not in {root}/rtl")
                excluded[relative] = excluded_lines(source_lines(source))
            if int(fields["l"]) in excluded[relative]:
                continue
            counts[(f"rtl/{relative}:{fields['l']}:{fields.get('n', '')}", fields.get("o", "line"))] += count
        elif page.startswith("v_covergroup"):
            counts[(fields["h"], "bin")] += count
        else:
            fail(f"point of unknown kind {page!r}")
    if not counts:
        fail(f"no points in {path}")
    return counts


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

    excluded = {}
    if not args.base and not args.keep:
        fail("no base: give --base, --keep or both")
    if args.base and not os.path.isfile(args.base):
        fail(f"no coverage file {args.base}")
    base = hits(args.base, args.root, excluded) if args.base else None
    for run in args.keep:
        name, sep, path = run.partition("=")
        if not sep or not os.path.isfile(path):
            fail(f"no coverage file for {run}")
        counts = hits(path, args.root, excluded)
        if base is None:
            base = defaultdict(int)
        elif args.base and not set(counts) <= set(base):
            fail(f"{name}: points that the base lacks, so the files come from different builds")
        for key, count in counts.items():
            base[key] += count
    print(f"base{' merge' if args.base else ''} with {len(args.keep)} runs kept: "
          f"{sum(1 for c in base.values() if c)} of {len(base)} points hit")

    adding = 0
    for run in args.runs:
        name, sep, path = run.partition("=")
        if not sep or not os.path.isfile(path):
            fail(f"no coverage file for {run}")
        counts = hits(path, args.root, excluded)
        new = sorted(key for key, count in counts.items() if count and not base.get(key))
        if not set(counts) <= set(base):
            fail(f"{name}: points that the base lacks, so the files come from different builds")
        adding += bool(new)
        print(f"{name}: {len(new)} points that the base misses")
        for point, kind in new:
            print(f"  {point} {kind}")
    print(f"{adding} of {len(args.runs)} runs add a point")


if __name__ == "__main__":
    sys.exit(main())

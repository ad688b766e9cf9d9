#!/usr/bin/env python3
"""Line, branch and cover-bin figures per RTL unit from a merged Verilator coverage file."""

import argparse
import os
import re
import sys
from collections import defaultdict

# Verilator's decision outcomes: the arms of an if chain, each case item, the
# implicit else of an if without one, and both sides of every ?: operator.
BRANCH_COMMENTS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}
ARM_COMMENTS = {"if", "elsif", "else", "case"}
RETURN = re.compile(r"\breturn\b")
RTL_PATH = re.compile(r"(?:^|/)rtl/((?!ram/models/)[^ ]+\.sv)$")


def fail(message):
    print(f"coverage: {message}", file=sys.stderr)
    sys.exit(1)


def parse(path):
    """Coverage points as (fields, count); any line that is not a point fails."""
    points = []
    with open(path, encoding="utf-8") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("# SystemC::Coverage"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                fail(f"{path}:{number}: unparsed line: {text[:80]!r}")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, sep, value = item.partition("\x02")
                if not sep:
                    fail(f"{path}:{number}: unparsed field {item!r}")
                fields[key] = value
            for key in ("f", "l", "page"):
                if key not in fields:
                    fail(f"{path}:{number}: point without {key!r}")
            points.append((fields, int(match.group(2))))
    return points


def excluded_lines(body):
    """Lines of assertion code: each ASSERTIONS section to its endmodule, and
    every `ifndef SYNTHESIS region."""
    lines = set()
    in_asserts = False
    depth = 0
    for number, line in enumerate(body, 1):
        stripped = line.strip()
        if stripped.startswith("// ASSERTIONS"):
            in_asserts = True
        if stripped.startswith("`ifndef SYNTHESIS"):
            depth = 1
        elif depth and stripped.startswith(("`ifdef", "`ifndef")):
            depth += 1
        if in_asserts or depth:
            lines.add(number)
        if depth and stripped.startswith("`endif"):
            depth -= 1
        if stripped.startswith("endmodule"):
            in_asserts = False
    return lines


def source_lines(source):
    with open(source, encoding="utf-8") as text:
        return text.read().split("\n")


def line_set(spec, lineno):
    result = set()
    for part in spec.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        result.update(range(int(first), int(last or first) + 1))
    return result or {lineno}


class Tally:
    """Points merged over instances, in the terms of the report."""

    def __init__(self):
        self.line_hits = defaultdict(int)  # (file, line) -> count
        self.branch = defaultdict(int)  # (file, line, column, comment) -> count
        self.bins = defaultdict(int)
        self.unmeasured = set()
        self.excluded_points = 0


def tally(points, root, sources):
    """Line, branch and bin counts of parsed points. sources caches each RTL
    file's text and assertion lines across calls."""
    counts = Tally()
    for fields, count in points:
        page = fields["page"]
        if page.startswith(("v_line", "v_branch")):
            match = RTL_PATH.search(os.path.normpath(fields["f"]))
            if not match:
                continue
            relative = match.group(1)
            if relative not in sources:
                source = os.path.join(root, "rtl", relative)
                if not os.path.isfile(source):
                    fail(f"coverage point in {relative}, which is not in {root}/rtl")
                text = source_lines(source)
                sources[relative] = (text, excluded_lines(text))
            text, excluded = sources[relative]
            lineno = int(fields["l"])
            if lineno in excluded:
                counts.excluded_points += 1
                continue
            comment = fields.get("o", "")
            covered_lines = line_set(fields.get("S", ""), lineno)
            # Verilator counts an arm after its last statement, so an arm that
            # ends in a return never counts: such arms are listed, not judged.
            last = text[max(covered_lines) - 1] if max(covered_lines) <= len(text) else ""
            if comment in ARM_COMMENTS and "S" in fields and RETURN.search(last):
                counts.unmeasured.add((relative, lineno, fields.get("n", ""), comment))
                continue
            for covered in covered_lines:
                if covered not in excluded:
                    counts.line_hits[(relative, covered)] += count
            if comment in BRANCH_COMMENTS:
                counts.branch[(relative, lineno, fields.get("n", ""), comment)] += count
        elif page.startswith("v_covergroup"):
            if "h" not in fields:
                fail(f"cover bin without a name: {fields}")
            counts.bins[fields["h"]] += count
        else:
            fail(f"point of unknown kind {page!r}")
    return counts


def floor_of(text):
    """UNIT:KIND:PERCENT, a listed unit's own floor for lines or branches."""
    unit, kind, figure = (text.split(":") + ["", ""])[:3]
    if kind not in ("lines", "branches"):
        raise argparse.ArgumentTypeError(f"{text!r}: kind must be lines or branches")
    try:
        return unit, kind, float(figure)
    except ValueError:
        raise argparse.ArgumentTypeError(f"{text!r}: no percentage") from None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True, help="merged coverage file")
    parser.add_argument("--root", required=True, help="repository root")
    parser.add_argument("--uncovered", help="write every uncovered RTL point here")
    parser.add_argument("--goal", type=float, default=90.0, help="percent of lines and of branches per unit")
    parser.add_argument("--floor", type=floor_of, action="append", default=[],
                        help="UNIT:lines|branches:PERCENT, a listed miss that fails below PERCENT")
    args = parser.parse_args()

    if not os.path.isfile(args.data):
        fail(f"no coverage file {args.data}")
    points = parse(args.data)

    counts = tally(points, args.root, {})
    line_hits, branch, bins, unmeasured = counts.line_hits, counts.branch, counts.bins, counts.unmeasured
    excluded_points = counts.excluded_points

    if not line_hits:
        fail("no RTL line points in the coverage file")

    def unit_of(relative):
        return relative.split("/")[0] if "/" in relative else "top"

    lines_by_unit = defaultdict(lambda: [0, 0])
    for (relative, _), count in line_hits.items():
        entry = lines_by_unit[unit_of(relative)]
        entry[0] += count > 0
        entry[1] += 1
    branches_by_unit = defaultdict(lambda: [0, 0])
    for key, count in branch.items():
        entry = branches_by_unit[unit_of(key[0])]
        entry[0] += count > 0
        entry[1] += 1

    def percent(hit, total):
        return f"{100.0 * hit / total:5.1f}%" if total else "   n/a"

    print(f"{'unit':8} {'lines':>15} {'line %':>7} {'branches':>15} {'branch %':>8}")
    totals = [0, 0, 0, 0]
    floors = {(unit, kind): figure for unit, kind, figure in args.floor}
    misses, notes = [], []
    units = sorted(set(lines_by_unit) | set(branches_by_unit))
    for unit, kind in floors:
        if unit not in units:
            misses.append(f"{unit} is listed with a floor of its {kind} but is not in the report")
    for unit in units:
        line_hit, line_total = lines_by_unit[unit]
        branch_hit, branch_total = branches_by_unit[unit]
        totals = [a + b for a, b in zip(totals, (line_hit, line_total, branch_hit, branch_total))]
        for kind, hit, total in (("lines", line_hit, line_total), ("branches", branch_hit, branch_total)):
            if not total:
                continue
            figure = round(100.0 * hit / total, 1)
            floor = floors.get((unit, kind))
            if floor is None and figure < args.goal:
                misses.append(f"{unit} {kind} {figure:.1f}% below the goal of {args.goal:.0f}%")
            elif floor is not None and figure < floor:
                misses.append(f"{unit} {kind} {figure:.1f}% below its listed floor of {floor:.1f}%")
            elif floor is not None and figure >= args.goal:
                notes.append(f"{unit} {kind} {figure:.1f}% meets the goal: take its floor out of cover.mk")
            elif floor is not None:
                notes.append(f"{unit} {kind} {figure:.1f}% below the goal of {args.goal:.0f}%, "
                             f"a listed miss with a floor of {floor:.1f}%")
        print(f"{unit:8} {line_hit:7}/{line_total:<7} {percent(line_hit, line_total):>7} "
              f"{branch_hit:7}/{branch_total:<7} {percent(branch_hit, branch_total):>8}")
    print(f"{'all':8} {totals[0]:7}/{totals[1]:<7} {percent(totals[0], totals[1]):>7} "
          f"{totals[2]:7}/{totals[3]:<7} {percent(totals[2], totals[3]):>8}")
    print(f"assertion points left out: {excluded_points}")
    by_unit = defaultdict(int)
    for key in unmeasured:
        by_unit[unit_of(key[0])] += 1
    print(f"arms ending in a return, not measured: {len(unmeasured)} "
          f"({', '.join(f'{unit} {count}' for unit, count in sorted(by_unit.items()))})")

    if args.uncovered:
        with open(args.uncovered, "w", encoding="utf-8") as out:
            for (relative, lineno, column, comment), count in sorted(branch.items()):
                if count == 0:
                    out.write(f"rtl/{relative}:{lineno}:{column} {comment}\n")
            for (relative, lineno), count in sorted(line_hits.items()):
                if count == 0:
                    out.write(f"rtl/{relative}:{lineno} line\n")
            for relative, lineno, column, comment in sorted(unmeasured):
                out.write(f"rtl/{relative}:{lineno}:{column} {comment} not measured (ends in a return)\n")

    print()
    print("cover bins")
    if not bins:
        fail("no cover bins in the coverage file")
    never = []
    for name, count in sorted(bins.items()):
        print(f"  {name}: {count}")
        if count == 0:
            never.append(name)
    print(f"{len(bins) - len(never)} of {len(bins)} bins hit")
    for name in never:
        misses.append(f"cover bin never hit: {name}")

    print()
    for note in notes:
        print(f"note: {note}")
    for miss in misses:
        print(f"MISS: {miss}")
    if misses:
        print(f"coverage FAILED: {len(misses)} misses")
        sys.exit(1)
    print("coverage goals met but for the listed floors" if notes else "coverage goals met")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Table of every blind acquisition in the run logs, with the worst case of each run."""
import pathlib
import re
import sys

ROW = re.compile(r"^ACQ-ROW (.*)$")
LOCK_SYMBOLS = 50000
FRONT_END_BUDGET = 20000  # the architecture's budget from start to LOCK.EQ_DD, shown but not judged


def rows(build):
    found = []
    for log in sorted(pathlib.Path(build).glob("*/run.log")):
        for line in log.read_text(errors="replace").splitlines():
            match = ROW.match(line)
            if match:
                fields = dict(item.split("=", 1) for item in match.group(1).split())
                fields["log"] = log.parent.name
                found.append(fields)
    return found


def number(text):
    return float(text.rstrip("%"))


def main():
    build = sys.argv[1] if len(sys.argv) > 1 else "build/tb"
    table = rows(build)
    if not table:
        print(f"no acquisition rows in {build}/*/run.log")
        sys.exit(1)
    header = ("run", "seed", "ch", "QAM", "MBd", "ppm", "carrier", "front end", "last try", "first packet",
              "restarts", "reloads", "MER dB")
    print("{:15s} {:>4s} {:>2s} {:>4s} {:>5s} {:>6s} {:>7s} {:>9s} {:>8s} {:>12s} {:>8s} {:>7s} {:>6s}".format(
        *header))
    for r in table:
        missed = number(r["first_packet"]) < 0 or number(r["first_packet"]) > LOCK_SYMBOLS
        print("{:15s} {:>4s} {:>2s} {:>4s} {:>5s} {:>6s} {:>7s} {:>9.0f} {:>8.0f} {:>12.0f} {:>8s} {:>7s} {:>6s}{}".format(
            r["run"], r["seed"], r["chan"], r["order"], r["baud"], r["ppm"], r["carrier"], number(r["front_end"]),
            number(r["front_end_last"]), number(r["first_packet"]), r["restarts"], r.get("timing_reloads", "-"),
            r["mer"], "  MISSED" if missed else ""))
    print()
    runs = sorted({r["run"] for r in table})
    for run in runs:
        group = [r for r in table if r["run"] == run]
        seeds = sorted({r["seed"] for r in group}, key=int)
        locked = [r for r in group if 0 <= number(r["first_packet"]) <= LOCK_SYMBOLS]
        line = f"{run}: {len(group)} acquisitions over seeds {','.join(seeds)}, {len(locked)} within {LOCK_SYMBOLS}"
        if locked:
            line += ", worst front end {:.0f}, worst first packet {:.0f}, most restarts {}, lowest MER {:.1f} dB".format(
                max(number(r["front_end"]) for r in locked), max(number(r["first_packet"]) for r in locked),
                max(int(r["restarts"]) for r in group), min(number(r["mer"]) for r in locked))
        over = [r for r in group if number(r["front_end"]) < 0 or number(r["front_end"]) > FRONT_END_BUDGET]
        line += f", {len(over)} without LOCK.EQ_DD within {FRONT_END_BUDGET} symbols"
        line += ", {} restarted".format(sum(1 for r in group if int(r["restarts"]) > 0))
        line += ", {} timing reloads".format(sum(int(r.get("timing_reloads", 0)) for r in group))
        print(line)


if __name__ == "__main__":
    main()

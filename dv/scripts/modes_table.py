#!/usr/bin/env python3
"""Table of the mode sweep's 120 crosses from the run logs, one line each, with a count per order."""
import argparse
import pathlib
import re
import sys

RUNS = 15
ROW = re.compile(r"^MODES-ROW (.*)$")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build")
    args = parser.parse_args()
    rows, missing = [], []
    for run in range(1, RUNS + 1):
        log = pathlib.Path(args.build) / f"modes_{run}" / "run.log"
        found = []
        if log.exists():
            for line in log.read_text(errors="replace").splitlines():
                match = ROW.match(line)
                if match:
                    found.append(dict(field.split("=", 1) for field in match.group(1).split()))
        if len(found) != 8:
            missing.append(run)
        rows += found

    print(f"{'run':>3} {'ch':>2} {'order':>5} {'D':>1} {'MBaud':>6} {'rolloff':>7} {'inv':>3} {'eq':>6} "
          f"{'ppm':>6} {'carrier':>7} {'lock':>7} {'MER':>5} {'reg':>5} {'rst':>3} result")
    for r in rows:
        print(f"{r['run']:>3} {r['chan']:>2} {r['order']:>5} {r['decim']:>1} {r['baud']:>6} {r['rolloff']:>7} "
              f"{r['invert']:>3} {r['eq']:>6} {r['ppm']:>6} {r['carrier']:>7} {r['first_packet']:>7} "
              f"{r['mer']:>5} {r['mer_reg']:>5} {r['restarts']:>3} {r['result']}")

    crosses = {(r["order"], r["decim"], r["rolloff"] != "0.15", r["invert"], r["eq"]) for r in rows}
    for order in ("16", "32", "64", "128", "256"):
        mine = [r for r in rows if r["order"] == order]
        passed = [r for r in mine if r["result"] == "pass"]
        line = f"{order}-QAM: {len(passed)} of {len(mine)} crosses acquired within 50,000 symbols and met the MER"
        locked = [float(r["first_packet"]) for r in mine if float(r["first_packet"]) >= 0]
        mer = [float(r["mer"]) for r in mine if float(r["mer"]) >= 0]
        if locked and mer:
            line += (f", first packet {min(locked):,.0f} to {max(locked):,.0f} symbols,"
                     f" MER {min(mer):.1f} to {max(mer):.1f} dB,"
                     f" {sum(int(r['restarts']) for r in mine)} automatic restarts")
        print(line)
    passed = sum(r["result"] == "pass" for r in rows)
    print(f"all: {passed} of {len(rows)} channels passed, {len(crosses)} distinct crosses of 120")
    if missing:
        print(f"runs without their eight rows (not run, or ended early): {' '.join(map(str, missing))}")
    return 0 if not missing and passed == len(rows) == 120 and len(crosses) == 120 else 1


if __name__ == "__main__":
    sys.exit(main())

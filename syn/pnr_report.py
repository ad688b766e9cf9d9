#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

DESIGN = "dh_demod"
CORNERS = ("WC", "BC")
CORNER_LINE = re.compile(r"^corner (\S+) setup_ws (\S+) setup_tns (\S+) hold_ws (\S+) hold_tns (\S+)$")


class Failure(Exception):
    pass


def number(text, where):
    try:
        return float(text)
    except ValueError:
        raise Failure(f"{where}: cannot read '{text}' as a number")


# FLOW'S METRICS
def read_metrics(path, keys):
    if not path.exists():
        raise Failure(f"{path} is missing")
    try:
        metrics = json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise Failure(f"{path}: {error}")
    values = {}
    for key in keys:
        if key not in metrics:
            raise Failure(f"{path}: no metric '{key}'")
        values[key] = number(str(metrics[key]), f"{path}: {key}")
    return values


# FINAL REPORT
def read_final_log(path):
    """Lines that the final report's hook writes: slack by corner, flip-flops and wiring faults."""
    if not path.exists():
        raise Failure(f"{path} is missing")
    corners, figures = {}, {}
    for line in path.read_text().splitlines():
        if line.startswith("corner "):
            match = CORNER_LINE.match(line)
            if not match:
                raise Failure(f"{path}: cannot read '{line}'")
            name, *values = match.groups()
            corners[name] = [number(value, f"{path}: {line}") for value in values]
        elif line.startswith(("flip_flops ", "wiring_faults ")):
            words = line.split()
            if len(words) != 2 or not words[1].isdigit():
                raise Failure(f"{path}: cannot read '{line}'")
            figures[words[0]] = int(words[1])
    for corner in CORNERS:
        if corner not in corners:
            raise Failure(f"{path}: no slack line for corner {corner}")
    for key in ("flip_flops", "wiring_faults"):
        if key not in figures:
            raise Failure(f"{path}: no '{key}' line")
    return corners, figures


# WALL TIME AND MEMORY
def read_time(path):
    if not path.exists():
        raise Failure(f"{path} is missing")
    text = path.read_text()
    wall = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)", text)
    memory = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
    if not wall or not memory:
        raise Failure(f"{path}: no wall time or peak memory")
    seconds = 0.0
    for part in wall.group(1).split(":"):
        seconds = seconds * 60 + number(part, str(path))
    return seconds, int(memory.group(1))


def main():
    run = Path(sys.argv[1])
    logs = run / "logs" / "asap7" / DESIGN / "base"
    missed = []
    try:
        finish = read_metrics(logs / "6_report.json", (
            "finish__design__core__area", "finish__design__instance__utilization",
            "finish__design__instance__count", "finish__design__instance__count__stdcell",
            "finish__design__instance__count__macros", "finish__design__instance__count__class:fill_cell"))
        route = read_metrics(logs / "5_2_route.json", ("detailedroute__route__drc_errors",))
        corners, figures = read_final_log(logs / "6_report.log")
        seconds, memory_kb = read_time(run / "time.txt")
    except Failure as failure:
        print(f"layout summary failed: {failure}", file=sys.stderr)
        (run / "summary.txt").write_text(f"FAILED: {failure}\n")
        return 1

    def verdict(ok, what):
        if not ok:
            missed.append(what)
        return "met" if ok else "MISSED"

    lines = ["Slack after detailed route, extracted wires (ps):",
             "  corner  setup WNS   setup TNS   hold WNS    hold TNS"]
    for corner in CORNERS:
        setup_ws, setup_tns, hold_ws, hold_tns = corners[corner]
        lines.append(f"  {corner:6s} {setup_ws:10.1f} {setup_tns:11.1f} {hold_ws:10.1f} {hold_tns:11.1f}")
        verdict(setup_ws >= 0, f"setup at {corner}")
        verdict(hold_ws >= 0, f"hold at {corner}")
    setup_ok = all(corners[c][0] >= 0 for c in CORNERS)
    hold_ok = all(corners[c][2] >= 0 for c in CORNERS)
    lines.append(f"Setup at both corners:       {'met' if setup_ok else 'MISSED'}")
    lines.append(f"Hold at both corners:        {'met' if hold_ok else 'MISSED'}")
    drc = int(route["detailedroute__route__drc_errors"])
    lines.append(f"Routing DRC violations:      {drc} ({verdict(drc == 0, 'routing DRC')})")
    faults = figures["wiring_faults"]
    lines.append(f"Wiring faults (opens):       {faults} ({verdict(faults == 0, 'every net routed')})")
    lines.append(f"Core area:                   {finish['finish__design__core__area']:.0f} um2")
    lines.append(f"Utilization:                 {100 * finish['finish__design__instance__utilization']:.1f}%")
    lines.append(f"Standard cells:              {finish['finish__design__instance__count__stdcell']:.0f} with taps, "
                 f"and {finish['finish__design__instance__count__class:fill_cell']:.0f} fill cells")
    lines.append(f"Flip-flops:                  {figures['flip_flops']}")
    lines.append(f"Macros:                      {finish['finish__design__instance__count__macros']:.0f}")
    lines.append(f"Wall time, peak memory:      {seconds / 60:.1f} min, {memory_kb / 1024 / 1024:.1f} GiB")
    lines.append("")
    lines.append("Result: " + ("all targets met" if not missed else "MISSED " + ", ".join(missed)))
    text = "\n".join(lines) + "\n"
    (run / "summary.txt").write_text(text)
    print(text, end="")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Compares the loaded channels of a mode-change run with its control run: decision digests and window MER."""
import argparse
import re
import sys

DIGEST = re.compile(r"^digest: channel (\d+) decision (\d+): ([0-9a-f]+)")
WINDOW = re.compile(r"^channel (\d+) (first|second) window: MER ([-0-9.]+) dB")


def read(path):
    digests, mer = {}, {}
    with open(path) as log:
        for line in log:
            match = DIGEST.match(line)
            if match:
                digests[(int(match.group(1)), int(match.group(2)))] = match.group(3)
            match = WINDOW.match(line)
            if match:
                mer[(int(match.group(1)), match.group(2))] = float(match.group(3))
    return digests, mer


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--control", required=True)
    parser.add_argument("--run", required=True)
    parser.add_argument("--move", type=float, default=0.2, help="dB allowed between the run and the control")
    parser.add_argument("--control-move", type=float,
                        help="dB that the control may move from the first window to the second")
    args = parser.parse_args()
    control_digests, control_mer = read(args.control)
    run_digests, run_mer = read(args.run)
    failed = False

    if not control_digests or set(control_digests) != set(run_digests):
        print(f"digests: {len(control_digests)} in the control run, {len(run_digests)} in the run, "
              "not the same checkpoints")
        failed = True
    differ = sorted(key for key in control_digests if run_digests.get(key) != control_digests[key])
    for chan, count in differ[:10]:
        print(f"channel {chan}: decisions differ from the control run by decision {count}")
    failed |= bool(differ)
    channels = sorted({chan for chan, _ in control_digests})
    print(f"digests: {len(control_digests)} checkpoints on channels {channels}, {len(differ)} differ")

    for chan in channels:
        keys = [(chan, "first"), (chan, "second")]
        if any(key not in control_mer or key not in run_mer for key in keys):
            print(f"channel {chan}: window MER missing from a log")
            failed = True
            continue
        control_move = control_mer[keys[1]] - control_mer[keys[0]]
        run_move = run_mer[keys[1]] - run_mer[keys[0]]
        paired = [run_mer[key] - control_mer[key] for key in keys]
        print(f"channel {chan}: MER {run_mer[keys[0]]:.2f} then {run_mer[keys[1]]:.2f} dB with the mode changes "
              f"({run_move:+.2f} dB), control {control_mer[keys[0]]:.2f} then {control_mer[keys[1]]:.2f} dB "
              f"({control_move:+.2f} dB), run minus control {paired[0]:+.2f} and {paired[1]:+.2f} dB")
        if any(abs(value) > args.move for value in paired):
            print(f"channel {chan}: MER differs from the control run by more than {args.move} dB")
            failed = True
        if args.control_move is not None:
            if abs(control_move) > args.control_move:
                print(f"channel {chan}: the control moved by {control_move:+.2f} dB, more than "
                      f"{args.control_move} dB, so the windows are too short to judge {args.move} dB")
                failed = True
            elif abs(run_move) > args.move:
                print(f"channel {chan}: MER moved by {run_move:+.2f} dB across the mode changes")
                failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

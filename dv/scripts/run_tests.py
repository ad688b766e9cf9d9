#!/usr/bin/env python3
"""Run make test targets in parallel and summarise them in one closing line."""
import concurrent.futures
import pathlib
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
KNOWN = ROOT / "dv" / "known_failures.txt"


def known_failures():
    names = {}
    if KNOWN.exists():
        for line in KNOWN.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                target, _, reason = line.partition(" ")
                names[target] = reason.strip()
    return names


def run(target):
    log = ROOT / "build" / "logs" / f"{target}.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    start = time.time()
    with log.open("w") as handle:
        result = subprocess.run(["make", "-s", "-C", str(ROOT), target],
                                stdout=handle, stderr=subprocess.STDOUT)
    return target, result.returncode, time.time() - start, log


def main():
    targets = sys.argv[1:]
    known = known_failures()
    jobs = max(1, min(len(targets), int(subprocess.check_output(["nproc"]))))
    passed, failed, expected = [], [], []
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for target, code, seconds, log in pool.map(run, targets):
            if code == 0:
                state = "PASS" if target not in known else "PASS (listed as known failure)"
                passed.append(target)
            elif target in known:
                state = f"KNOWN FAILURE: {known[target]}"
                expected.append(target)
            else:
                state = "FAIL"
                failed.append(target)
            print(f"{target:32s} {seconds:7.1f} s  {state}")
            if code != 0:
                tail = log.read_text().splitlines()[-15:]
                print("\n".join("    " + line for line in tail))
    if expected:
        print(f"{len(expected)} of the failures are listed known issues")
    print(f"{len(passed)} passed, {len(failed) + len(expected)} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()

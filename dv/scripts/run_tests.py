#!/usr/bin/env python3
"""Run make test targets in parallel and summarise them in one closing line."""
import concurrent.futures
import os
import pathlib
import re
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
KNOWN = ROOT / "dv" / "known_failures.txt"

# A failure line is a simulator error or fatal, a failed software check, or a
# FAIL verdict of a C bench. The closing lines below are the last verdict of
# the testbench and of the equalizer model bench, printed only when the run
# reaches its end.
FAILURE_LINE = re.compile(r"^(SW ERROR|ERROR|FATAL):|\bFAIL(ED)?\b")
CLOSING_LINE = re.compile(r"^TEST FAILED\b|^FAILED: \d+ settings$")


class Known:
    def __init__(self, reason):
        self.reason = reason
        self.patterns = []


def known_failures():
    """Listed targets, each with its reason and the patterns of its failure lines."""
    known = {}
    entry = None
    if not KNOWN.exists():
        return known
    for number, line in enumerate(KNOWN.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        if line[0].isspace():
            if entry is None:
                sys.exit(f"{KNOWN}:{number}: pattern before any target")
            try:
                entry.patterns.append(re.compile(line.strip()))
            except re.error as error:
                sys.exit(f"{KNOWN}:{number}: bad pattern: {error}")
            continue
        target, _, reason = line.partition(" ")
        entry = known[target] = Known(reason.strip())
    return known


def judge_known(entry, text):
    """Problems that keep a listed run from passing as its known failure."""
    lines = text.splitlines()
    if not entry.patterns:
        return ["listed without failure patterns, so its failure is not checked"]
    problems = []
    if not any(CLOSING_LINE.search(line) for line in lines):
        problems.append("the run did not reach its closing verdict (build error, crash or watchdog)")
    matched = [0] * len(entry.patterns)
    for line in lines:
        if not FAILURE_LINE.search(line) or CLOSING_LINE.search(line):
            continue
        hits = [i for i, pattern in enumerate(entry.patterns) if pattern.search(line)]
        if not hits:
            problems.append(f"failure not listed: {line.strip()}")
        for i in hits:
            matched[i] += 1
    for pattern, count in zip(entry.patterns, matched):
        if count == 0:
            problems.append(f"listed failure not seen: {pattern.pattern}")
    return problems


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
    jobs = int(os.environ.get("TEST_JOBS") or subprocess.check_output(["nproc"]))
    jobs = max(1, min(len(targets), jobs))
    passed, failed, expected, fixed = [], [], [], []
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for target, code, seconds, log in pool.map(run, targets):
            problems = []
            if code == 0:
                state = "PASS"
                passed.append(target)
                if target in known:
                    state = "PASS, BUT LISTED AS A KNOWN FAILURE: take it off dv/known_failures.txt"
                    fixed.append(target)
            elif target in known:
                problems = judge_known(known[target], log.read_text(errors="replace"))
                if problems:
                    state = "FAIL (listed known failure, but not for its listed reason alone)"
                    failed.append(target)
                else:
                    state = f"KNOWN FAILURE: {known[target].reason}"
                    expected.append(target)
            else:
                state = "FAIL"
                failed.append(target)
            print(f"{target:32s} {seconds:7.1f} s  {state}")
            for problem in problems:
                print(f"    {problem}")
            if code != 0 and (target not in known or problems):
                tail = log.read_text(errors="replace").splitlines()[-15:]
                print("\n".join("    " + line for line in tail))
    if expected:
        print(f"{len(expected)} of the failures are listed known issues, each for its listed checks alone")
    if fixed:
        print(f"LISTED AS KNOWN FAILURES BUT PASSED: {' '.join(fixed)}")
    print(f"{len(passed)} passed, {len(failed) + len(expected)} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()

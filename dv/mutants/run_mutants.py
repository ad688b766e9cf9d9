#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COPIED = ["rtl", "dv", "tools", "sw", "formal", "syn", "Makefile"]
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "test", "state", "old", "new", "note"]

# A surviving row in one of these states does not fail the run
EXCUSED = ("equivalent", "waived")
MAX_WAIVED = 2


def read_rows(path):
    rows = []
    for line in path.read_text().splitlines():
        if line.startswith("#") or line.startswith("id\t") or not line.strip():
            continue
        fields = line.split("\t")
        if len(fields) < len(COLUMNS) - 1:
            sys.exit(f"{path.name}: row with {len(fields)} fields: {line}")
        rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return rows


def child_env():
    # The copy runs its own make, away from the caller's job server
    env = dict(os.environ)
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES"):
        env.pop(name, None)
    return env


def run_limited(command, cwd, log, limit):
    """Run a command in its own process group; return its exit code or None on time-out."""
    with log.open("w") as handle:
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   env=child_env(), start_new_session=True)
        try:
            return process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def make_copy(source, folder):
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    for name in COPIED:
        path = source / name
        if path.is_dir():
            shutil.copytree(path, folder / name)
        elif path.exists():
            shutil.copy2(path, folder / name)
        else:
            raise FileNotFoundError(path)


def plant(folder, row):
    """Apply the row's fault to the copy; return the line used, or None if the line is gone."""
    path = folder / row["file"]
    if not path.exists():
        return None
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    candidates = [number] if 0 < number <= len(lines) and lines[number - 1].strip() == row["old"] else []
    if not candidates:
        # The line may have moved; it is used only if its text is unique in the file
        matches = [i + 1 for i, line in enumerate(lines) if line.strip() == row["old"]]
        candidates = matches if len(matches) == 1 else []
    if not candidates:
        return None
    used = candidates[0]
    line = lines[used - 1]
    indent = line[:len(line) - len(line.lstrip())]
    ending = "\n" if line.endswith("\n") else ""
    lines[used - 1] = indent + row["new"] + ending
    path.write_text("".join(lines))
    return used


def builds(folder):
    """Elaborate the whole design with the open front end; a failure is no build."""
    log = folder / "elab.log"
    code = run_limited(["slang", "-q", "-F", "rtl/dh_demod_sim.f", "--top", "dh_demod"],
                       folder, log, 120)
    return code == 0


def first_failure(log):
    lines = log.read_text(errors="replace").splitlines()
    patterns = [(r"^\s*%?(error|fatal)\b", re.IGNORECASE), (r"\bFAIL(ED)?\b", 0),
                (r"watchdog", re.IGNORECASE), (r"error", re.IGNORECASE)]
    for pattern, flags in patterns:
        for line in lines:
            if re.search(pattern, line, flags):
                return line.strip()[:160]
    return "non-zero exit"


def run_reference(source, build, test, limit):
    folder = build / "reference" / test
    make_copy(source, folder)
    start = time.time()
    code = run_limited(["make", "-s", test], folder, folder / "test.log", limit)
    return test, code, time.time() - start


def run_row(source, build, row, limit):
    folder = build / row["id"]
    make_copy(source, folder)
    used = plant(folder, row)
    if used is None:
        return row, "line gone", "old text not found in the copy", 0.0
    moved = "" if used == int(row["line"]) else f" (line moved to {used})"
    if not builds(folder):
        return row, "no build", first_failure(folder / "elab.log") + moved, 0.0
    start = time.time()
    log = folder / "test.log"
    code = run_limited(["make", "-s", row["test"]], folder, log, limit)
    seconds = time.time() - start
    if code is None:
        return row, "timeout", f"no result after {limit} s{moved}", seconds
    if code == 0:
        return row, "survived", f"{row['test']} passed{moved}", seconds
    return row, "killed", first_failure(log) + moved, seconds


def check_table(source, units):
    rows = read_rows(TABLE)
    problems = 0
    seen = set()
    for row in rows:
        path = source / row["file"]
        lines = path.read_text().splitlines() if path.exists() else []
        number = int(row["line"])
        if row["id"] in seen:
            print(f"{row['id']}: duplicate id")
            problems += 1
        seen.add(row["id"])
        if row["old"] == row["new"]:
            print(f"{row['id']}: old and new text are the same")
            problems += 1
        if 0 < number <= len(lines) and lines[number - 1].strip() == row["old"]:
            continue
        matches = [i + 1 for i, line in enumerate(lines) if line.strip() == row["old"]]
        if len(matches) == 1:
            print(f"{row['id']}: {row['file']} line moved from {number} to {matches[0]}")
        else:
            print(f"{row['id']}: line gone from {row['file']}")
            problems += 1
    active = sum(1 for r in rows if r["unit"] in units)
    print(f"{len(rows)} rows, {active} run by make mutants, {len(rows) - active} pending")
    print(f"{len(rows) - problems} passed, {problems} failed")
    return 1 if problems else 0


def main():
    parser = argparse.ArgumentParser(description="Run the mutant table against its tests.")
    parser.add_argument("--units", nargs="+", required=True, help="units whose rows are run")
    parser.add_argument("--ids", nargs="*", default=[], help="run only these rows")
    parser.add_argument("--pending-ids", nargs="*", default=[],
                        help="rows whose catching run does not pass yet; listed as pending, not run")
    parser.add_argument("--source", default=str(ROOT), help="tree that is copied for each row")
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock seconds per test")
    parser.add_argument("--check", action="store_true",
                        help="check every row against the sources without running a test")
    args = parser.parse_args()
    if args.check:
        return check_table(pathlib.Path(args.source).resolve(), args.units)

    source = pathlib.Path(args.source).resolve()
    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    rows = read_rows(TABLE)
    held = set(args.pending_ids) - set(args.ids)
    selected = [r for r in rows if r["unit"] in args.units and (not args.ids or r["id"] in args.ids)
                and r["id"] not in held]
    pending = [r for r in rows if r["unit"] not in args.units or r["id"] in held]
    waived = [r for r in rows if r["state"] == "waived"]
    if len(waived) > MAX_WAIVED:
        sys.exit(f"{len(waived)} rows are waived, at most {MAX_WAIVED} may be")
    for row in waived + [r for r in rows if r["state"] == "equivalent"]:
        if not row["note"].strip():
            sys.exit(f"{row['id']} is {row['state']} without a reason in its note")
    if not selected:
        print("no mutant selected")
        print("0 passed, 1 failed")
        return 1

    # Every test must pass on the unchanged copy, or its kills mean nothing
    tests = sorted({r["test"] for r in selected})
    broken = set()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for test, code, seconds in pool.map(lambda t: run_reference(source, build, t, args.timeout), tests):
            state = "passes" if code == 0 else ("timed out" if code is None else "FAILS")
            print(f"reference {test:24s} {seconds:6.1f} s  {state}")
            if code != 0:
                broken.add(test)

    results = []
    runnable = [r for r in selected if r["test"] not in broken]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_row, source, build, r, args.timeout) for r in runnable]
        for future in concurrent.futures.as_completed(futures):
            results.append(future.result())
    for row in selected:
        if row["test"] in broken:
            results.append((row, "not run", f"{row['test']} fails without the fault", 0.0))
    results.sort(key=lambda item: item[0]["id"])

    passed, failed, excused = 0, 0, 0
    lines = []
    for row, outcome, detail, seconds in results:
        mark = outcome
        if outcome == "killed":
            passed += 1
        elif outcome == "survived" and row["state"] in EXCUSED:
            excused += 1
            mark = f"survived, {row['state']}"
        else:
            failed += 1
        print(f"{row['id']}  {row['unit']:7s} {row['test']:16s} {seconds:6.1f} s  {mark:22s} {detail}")
        lines.append("\t".join([row["id"], row["unit"], row["test"], outcome, f"{seconds:.1f}", detail]))
    (build / "results.tsv").write_text("".join(line + "\n" for line in lines))

    if excused:
        print(f"{excused} survivors are proved equivalent or waived in the table")
    if pending:
        print(f"{len(pending)} rows pending, not run ({', '.join(r['id'] for r in pending)})")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
import argparse
import os
import pathlib
import shutil
import subprocess
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import run_mutants  # noqa: E402

ROOT = run_mutants.ROOT


def file_lists(rtl, unit, black_boxes=True):
    # Macro tiles stay black boxes, read from their models for the ports only
    macros = sorted(path.stem for path in (rtl / "ram" / "models").glob("fake*.sv"))
    lists = [f"--blackboxed-module {name}" for name in macros] if black_boxes else []
    lists += [rtl / "dh_pkg.sv", "-F", rtl / "ram" / "models" / "models.f", "-F", rtl / "ram" / "ram.f"]
    if unit != "ram":
        lists += ["-F", rtl / "ctx" / "ctx.f"]
    # The beat pipeline is shared by several units
    if unit not in ("ram", "ctx"):
        lists += ["-F", rtl / "common" / "common.f"]
    if unit not in ("ram", "ctx", "common"):
        lists += ["-F", rtl / unit / f"{unit}.f"]
    return " ".join(str(item) for item in lists)


def prove_sequential(folder, row, top, params, limit, wrapper=None):
    """Miter of gold and gate from one all-zero state under free inputs, reset included."""
    # The macro models are read in full, so that both sides hold the same memories. A
    # wrapper from dv/mutants/proof may zero the outputs that are not valid.
    extra = f" {wrapper}" if wrapper else ""
    lines = []
    for side in ("gold", "gate"):
        lines += [
            "read_slang --ignore-assertions"
            f" {file_lists(folder / side / 'rtl', row['unit'], black_boxes=False)}{extra}"
            f" --top {top} {params}",
            f"prep -flatten -top {top}",
            "memory_map",
            f"rename {top} {side}",
            f"design -stash {side}",
        ]
    lines += [
        "design -copy-from gold -as gold gold",
        "design -copy-from gate -as gate gate",
        "miter -equiv -flatten -ignore_gold_x gold gate miter",
        "hierarchy -top miter",
        "select -module miter",
        "setundef -undriven -zero",
        "setundef -init -zero",
        "select -clear",
        "techmap",
        "dffunmap",
        "opt -fast -nodffe -nosdff",
        "aigmap",
        "opt_clean",
        # Unknown values left by the macro models after a write, and by selects past a
        # vector's end, read as zero on both sides
        "setundef -zero",
        f"write_aiger -zinit {folder / 'miter.aig'}",
    ]
    script = folder / "miter.ys"
    script.write_text("\n".join(lines) + "\n")
    if subprocess.run(["yosys", "-q", "-s", str(script)], cwd=folder).returncode:
        return 1
    # Sequential equivalence of the miter, decided by abc
    try:
        result = subprocess.run(["yosys-abc", "-c", "read_aiger miter.aig; dprove"], cwd=folder,
                                capture_output=True, text=True, timeout=limit)
    except subprocess.TimeoutExpired:
        print(f"{row['id']}: dprove gave no answer within {limit} s")
        return 1
    print(result.stdout)
    proved = result.returncode == 0 and "Networks are equivalent" in result.stdout
    print(f"{row['id']}: dprove {'proved the miter' if proved else 'found no proof'}"
          f" ({top} {params})".rstrip())
    return 0 if proved else 1


def main():
    parser = argparse.ArgumentParser(
        description="Prove one mutant equivalent to the unchanged RTL with eqy.")
    parser.add_argument("id")
    parser.add_argument("--top", help="module to compare; the file's own module by default")
    parser.add_argument("--param", action="append", default=[], help="NAME=VALUE of the top")
    parser.add_argument("--sequential", action="store_true",
                        help="prove a miter of the two designs from one start state with sby")
    parser.add_argument("--wrapper", help="file of dv/mutants/proof holding the --top module"
                        " of a sequential proof")
    parser.add_argument("--depth", type=int, default=10, help="time steps of eqy's sat strategy")
    parser.add_argument("--limit", type=int, default=1800, help="seconds for the proof engine")
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants" / "eqy"))
    args = parser.parse_args()

    rows = {row["id"]: row for row in run_mutants.read_rows(run_mutants.TABLE)}
    if args.id not in rows:
        sys.exit(f"no row {args.id}")
    row = rows[args.id]
    top = args.top or pathlib.Path(row["file"]).stem

    folder = pathlib.Path(args.build).resolve() / args.id
    if folder.exists():
        shutil.rmtree(folder)
    for side in ("gold", "gate"):
        shutil.copytree(ROOT / "rtl", folder / side / "rtl")
    if run_mutants.plant(folder / "gate", row) is None:
        sys.exit(f"{args.id}: line gone")

    # Memories become flip-flops so that both sides are plain netlists
    params = " ".join(f"-G {p}" for p in args.param)
    if args.sequential:
        wrapper = ROOT / "dv" / "mutants" / "proof" / args.wrapper if args.wrapper else None
        return prove_sequential(folder, row, top, params, args.limit, wrapper)
    sections = []
    for side in ("gold", "gate"):
        sections.append(
            f"[{side}]\n"
            f"read_slang --ignore-assertions {file_lists(folder / side / 'rtl', row['unit'])}"
            f" --top {top} {params}\n"
            f"prep -flatten -top {top}\n"
            "memory_map\n"
            "opt_clean -purge\n")
    config = folder / f"{args.id}.eqy"
    config.write_text("\n".join(sections) + f"\n[strategy sat]\nuse sat\ndepth {args.depth}\n")
    try:
        result = subprocess.run(["eqy", "-f", "-j", str(os.cpu_count() or 1), "-d", str(folder / "work"),
                                 str(config)], cwd=folder, timeout=args.limit)
    except subprocess.TimeoutExpired:
        print(f"{args.id}: eqy gave no answer within {args.limit} s")
        return 1
    print(f"{args.id}: eqy {'proved the mutant equivalent' if result.returncode == 0 else 'found no proof'}"
          f" ({top} {params})".rstrip())
    return result.returncode


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
import argparse
import hashlib
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
SEED = "dh-mutants-1"
PER_CLASS = 15

# Fastest test that runs each unit's lines
UNIT_TESTS = {
    "rs": "test-rs",
    "sched": "test-sched",
    "ctx": "test-sched",
    "ram": "test-sched",
    "eq": "test-eq-sim",
    "interp": "test-interp-sim",
    "decim": "test-tb-trace",
    "agc": "test-tb-trace",
    "derot": "test-tb-trace",
    "mf": "test-tb-trace",
    "demap": "test-tb-trace",
    "fsync": "test-tb-one",
    "deint": "test-tb-one",
    "pktbuf": "test-tb-one",
    "out": "test-tb-one",
    "ctrl": "test-tb-one",
    "meas": "test-tb-mer-reg",
    "common": "test-tb-trace",
    "gate": "test-tb-stale-sample",
}

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "test", "state", "old", "new", "note"]
HEADER = [
    "# Deliberate test bugs. Each row is a one-line fault that run_mutants.py applies to a",
    "# copy of the sources under build/mutants/<id>/, never to rtl/. Drawn by draw_mutants.py.",
]

# Name parts that make an assigned or connected signal control
CONTROL_WORDS = {
    "valid", "ready", "first", "last", "sop", "eop", "state", "cnt", "count", "counter",
    "ptr", "wptr", "rptr", "addr", "waddr", "raddr", "we", "re", "ce", "en", "enable",
    "flag", "fresh", "open", "start", "done", "flush", "pop", "push", "drop", "busy",
    "full", "empty", "running", "overflow", "under", "chan", "slot", "beat", "phase",
    "epoch", "restart", "swap", "sel", "lock", "locked", "err", "stall", "idx", "index",
    "pend", "mode", "req", "ack", "grant", "wrap", "strobe", "stb", "active", "live",
    "tick", "decide", "recentre", "run", "row", "cap", "wb", "rd", "wr", "hit",
    "take", "accept", "clear", "credit", "owner", "turn", "pos", "head", "tail",
}

DECL_WORDS = {
    "logic", "wire", "reg", "bit", "int", "integer", "byte", "shortint", "longint", "genvar",
    "parameter", "localparam", "typedef", "input", "output", "inout", "import", "export",
    "module", "endmodule", "package", "endpackage", "function", "endfunction", "task",
    "endtask", "struct", "enum", "union", "string", "real", "automatic", "static",
}
STRUCTURAL = re.compile(
    r"^(always_ff|always_comb|always_latch|always|initial|final|generate|endgenerate|"
    r"end|endcase|begin|else|default|for)\b")
ASSERTION = re.compile(r"^(\w+\s*:\s*)?(assert|assume|cover|restrict|property|sequence)\b")


# OPERATORS
# Tried in this order; the first that applies to a line gives its fault.
def _sub(pattern, new):
    return ("re", re.compile(pattern), new)


OPERATORS = [
    ("eq_to_ne", _sub(r"(?<![=!<>])==(?!=)", "!=")),
    ("ne_to_eq", _sub(r"!=(?!=)", "==")),
    ("and_to_or", _sub(r"&&", "||")),
    ("or_to_and", _sub(r"\|\|", "&&")),
    ("lt_to_le", _sub(r"(?<![<])<(?![<=])", "<=")),
    ("le_to_lt", _sub(r"(?<![<])<=", "<")),
    ("gt_to_ge", _sub(r"(?<![>\-=])>(?![>=])", ">=")),
    ("ge_to_gt", _sub(r"(?<![>])>=", ">")),
    ("add_to_sub", ("binary", "+", "-")),
    ("sub_to_add", ("binary", "-", "+")),
    ("one_to_zero", _sub(r"(?<![\w'])1'b1(?!\w)", "1'b0")),
    ("zero_to_one", _sub(r"(?<![\w'])1'b0(?!\w)", "1'b1")),
    ("drop_not", _sub(r"!(?!=)", "")),
    ("drop_invert", _sub(r"~(?![&|^])", "")),
    ("and_to_or_bit", _sub(r"(?<![&])&(?![&=])", "|")),
    ("or_to_and_bit", _sub(r"(?<![|])\|(?![|=\-])", "&")),
    ("xor_to_or", _sub(r"(?<![~])\^(?![~=])", "|")),
    ("fill_flip", ("fill",)),
    ("constant_plus_one", ("constant",)),
    ("index_minus_one", ("index",)),
]


def bracket_depths(text):
    depth, out = 0, []
    for ch in text:
        if ch == "[":
            depth += 1
        out.append(depth)
        if ch == "]":
            depth = max(0, depth - 1)
    return out


def binary_sites(region, symbol):
    depths = bracket_depths(region)
    for pos, ch in enumerate(region):
        if ch != symbol or depths[pos]:
            continue
        after = region[pos + 1:pos + 2]
        if after in ("+", "-", ":", "=", ">") or region[pos - 1:pos] in ("+", "-"):
            continue
        before = region[:pos].rstrip()
        if before and (before[-1].isalnum() or before[-1] in "_)]}'"):
            yield pos


def constant_sites(region):
    depths = bracket_depths(region)
    sized = re.compile(r"(?<![\w'])(\d+)'(s?)([dh])([0-9a-fA-F_]+)(?![\w'])")
    bare = re.compile(r"(?<![\w'.$])(\d+)(?![\w'.])")
    sites = []
    for match in sized.finditer(region):
        if depths[match.start()]:
            continue
        size, sign, base = int(match.group(1)), match.group(2), match.group(3)
        value = int(match.group(4).replace("_", ""), 10 if base == "d" else 16)
        value = value + 1 if value + 1 < (1 << size) else value - 1
        digits = str(value) if base == "d" else format(value, "X")
        sites.append((match.start(), match.end(), f"{size}'{sign}{base}{digits}"))
    for match in bare.finditer(region):
        if depths[match.start()] or any(s <= match.start() < e for s, e, _ in sites):
            continue
        sites.append((match.start(), match.end(), str(int(match.group(1)) + 1)))
    return sorted(sites)


def apply_operator(region):
    """Return (operator, mutated region) for the first operator that applies."""
    for name, spec in OPERATORS:
        kind = spec[0]
        if kind == "re":
            match = spec[1].search(region)
            if match:
                return name, region[:match.start()] + spec[2] + region[match.end():]
        elif kind == "binary":
            for pos in binary_sites(region, spec[1]):
                return name, region[:pos] + spec[2] + region[pos + 1:]
        elif kind == "fill":
            match = re.search(r"(?<![\w'])'([01])(?![\w'])", region)
            if match:
                flipped = "'1" if match.group(1) == "0" else "'0"
                return name, region[:match.start()] + flipped + region[match.end():]
        elif kind == "constant":
            sites = constant_sites(region)
            if sites:
                start, end, text = sites[0]
                return name, region[:start] + text + region[end:]
        elif kind == "index":
            match = re.search(r"\[(\d+)\]", region)
            if match:
                value = int(match.group(1))
                value = value - 1 if value > 0 else value + 1
                return name, region[:match.start()] + f"[{value}]" + region[match.end():]
    return None, None


# LINE SCAN
def strip_comments(lines):
    """Code part of every line, with block and line comments blanked."""
    code, in_block = [], False
    for line in lines:
        out, i = [], 0
        while i < len(line):
            if in_block:
                end = line.find("*/", i)
                if end < 0:
                    i = len(line)
                else:
                    in_block, i = False, end + 2
            elif line.startswith("/*", i):
                in_block, i = True, i + 2
            elif line.startswith("//", i):
                break
            elif line[i] == '"':
                end = line.find('"', i + 1)
                end = len(line) - 1 if end < 0 else end
                out.append(line[i:end + 1])
                i = end + 1
            else:
                out.append(line[i])
                i += 1
        code.append("".join(out).rstrip())
    return code


def depth_change(text):
    return sum(text.count(c) for c in "([{") - sum(text.count(c) for c in ")]}")


def words_of(name):
    return {part for part in re.split(r"[^a-z]+", name.lower()) if part}


DECLARATION = re.compile(
    r"^\s*(?:(?:input|output|inout)\s+)?(logic|bit|wire|reg|\w+_[te])\s+(signed\s+)?"
    r"((?:\[[^\]]*\]\s*)*)(\w+(?:\s*\[[^\]]*\])*(?:\s*,\s*\w+(?:\s*\[[^\]]*\])*)*)\s*[;,]?$")


def declared_kinds(code):
    """Map each declared name to bit, enum or word."""
    kinds = {}
    for text in code:
        match = DECLARATION.match(text)
        if not match:
            continue
        base, packed = match.group(1), match.group(3).strip()
        if base.endswith("_e"):
            kind = "enum"
        elif base in ("logic", "bit", "wire", "reg") and not packed:
            kind = "bit"
        else:
            kind = "word"
        for name in re.findall(r"(\w+)(?:\s*\[[^\]]*\])*", match.group(4)):
            kinds[name] = kind
    return kinds


def is_control_target(target, kinds):
    """Control when the target is one bit, an enum state or has a control name part."""
    target = re.sub(r"\[[^\]]*\]", "", target).strip("{} ")
    base = re.match(r"\w*", target).group(0)
    if kinds.get(base) in ("bit", "enum"):
        return True
    # A struct field names itself, and re is the real part of a sample
    # unless it is a RAM read enable
    name = re.sub(r"\.(re|im)\b", "", target)
    name = name.rsplit(".", 1)[-1] if "." in name else name
    parts = words_of(name)
    if "re" in parts and not ({"ram", "i", "o"} & parts):
        parts.discard("re")
    for part in parts:
        if part in CONTROL_WORDS:
            return True
        if any(len(word) >= 4 and word in part for word in CONTROL_WORDS):
            return True
    return False


def is_constant_function(header):
    args = re.search(r"\((.*)\)", header)
    if not args or not args.group(1).strip():
        return True
    return all(re.match(r"\s*(input\s+)?(int|string)\b", a) for a in args.group(1).split(","))


def scan_file(path, unit):
    """Yield (line number, class, region start, region end) of every eligible line."""
    lines = path.read_text().splitlines()
    code = strip_comments(lines)
    kinds = declared_kinds(code)
    in_excluded = 0
    ifdef_stack = []
    stmt = None  # kind, target, depth, instance ports open
    case_depth = 0
    function_name = None
    skip_function = False
    for number, text in enumerate(code, start=1):
        stripped = text.strip()
        if not stripped:
            continue

        # Assertion blocks
        if re.match(r"`ifn?def\b", stripped):
            excluded = stripped.startswith("`ifndef") and "SYNTHESIS" in stripped
            ifdef_stack.append(excluded)
            in_excluded += excluded
            continue
        if stripped.startswith("`endif"):
            if ifdef_stack and ifdef_stack.pop():
                in_excluded -= 1
            continue
        if stripped.startswith("`"):
            continue
        if in_excluded:
            continue

        # Functions
        if re.match(r"function\b", stripped):
            function_name = re.search(r"(\w+)\s*\(", stripped)
            function_name = function_name.group(1) if function_name else "function"
            skip_function = is_constant_function(stripped)
        if stripped.startswith("endfunction"):
            function_name, skip_function = None, False
            continue

        # Statement start
        offset = len(text) - len(text.lstrip())
        start_of_statement = stmt is None
        if start_of_statement:
            body = stripped
            lead = re.match(r"^(end\s+)?(else\s+)?", body)
            prefix = lead.group(0)
            body = body[len(prefix):]
            if case_depth and not re.match(r"^(if|case|unique|priority|begin|end)\b", body):
                label = re.match(r"^([^=?]*?[^:]):(?!:)\s*", body)
                if label and label.group(1).count("(") == label.group(1).count(")"):
                    prefix += label.group(0)
                    body = body[len(label.group(0)):]
            first_word = re.match(r"^[\w$`#]+|^\S", body).group(0) if body else ""
            kind, target, region_at = "other", "", len(text) - len(text.lstrip()) + len(prefix)
            if not body or body.startswith("begin") or body.startswith("end"):
                kind = "structural"
            elif first_word in DECL_WORDS or re.match(r"^\w+(::\w+)?_[te]\b", body) \
                    or re.match(r"^\w+(::\w+)?_[te]\s", body):
                kind = "decl"
            elif ASSERTION.match(body) or body.startswith("$") or re.match(r"^\w+\s*:$", body):
                kind = "assertion"
            elif body.startswith("#(") or body.startswith("(") or body.startswith(")"):
                kind = "decl"
            elif re.match(r"^(if|for)\b.*\bbegin\s*:\s*g_", body) or body.startswith("for"):
                kind = "structural"
            elif STRUCTURAL.match(body):
                kind = "structural"
            elif re.match(r"^(unique\s+|priority\s+)?case[zx]?\b", body):
                kind, target = "case", ""
                region_at += re.match(r"^(unique\s+|priority\s+)?case[zx]?", body).end()
            elif re.match(r"^if\b", body):
                kind = "cond"
                region_at += 2
            elif body.startswith("return"):
                kind, target = "return", function_name or ""
                region_at += len("return")
            elif re.match(r"^\w+\s*(#\s*\(|\w+\s*\()", body) and "=" not in body:
                kind = "instance"
            else:
                assign = re.match(r"^(assign\s+)?([^=()<>!]+?)\s*(<=|[\^|&+\-]?=)(?!=)\s*", body)
                if assign:
                    kind, target = "assign", assign.group(2)
                    region_at += assign.end()
            stmt = {"kind": kind, "target": target, "depth": 0, "ports": False, "case": False}
            if kind == "case":
                stmt["case"] = True
        else:
            region_at = offset

        kind = stmt["kind"]
        eligible = kind in ("cond", "case", "return", "assign", "instance") and not skip_function
        if kind == "instance":
            port = re.match(r"^\s*\.(\w+)\s*\(", text)
            if stmt["ports"] and port:
                target = port.group(1)
                region_at = port.end()
            else:
                eligible = False
                target = ""
            if re.match(r"^\s*\)\s*\w+\s*\($", text) or re.match(r"^\s*\w+\s+\w+\s*\($", text):
                stmt["ports"] = True
        else:
            target = stmt["target"]
        if function_name and re.match(r"function\b", stripped):
            eligible = False

        if eligible:
            flag = re.fullmatch(r"\s*1'b[01]\s*;?\s*", text[region_at:])
            control = kind in ("cond", "case") or bool(flag) or is_control_target(target, kinds)
            yield number, "control" if control else "datapath", region_at, len(text)

        # Statement end
        stmt["depth"] += depth_change(text)
        ends = False
        if stmt["depth"] <= 0:
            if stripped.endswith(";") or re.search(r"\bbegin(\s*:\s*\w+)?$", stripped):
                ends = True
            elif kind in ("structural", "assertion") and not stripped.endswith(","):
                ends = stmt["depth"] == 0 and not stripped.endswith("(")
            elif stmt["case"]:
                ends = True
            elif re.match(r"^(end|endcase|else|end else)$", stripped):
                ends = True
            elif re.match(r"^\w+\s*:$", stripped):
                ends = True
        if stmt["case"] and ends:
            case_depth += 1
        if re.match(r"^endcase\b", stripped):
            case_depth = max(0, case_depth - 1)
        if ends:
            stmt = None


def eligible_lines():
    pool = []
    for unit_dir in sorted((ROOT / "rtl").iterdir()):
        if not unit_dir.is_dir() or unit_dir.name not in UNIT_TESTS:
            continue
        for path in sorted(unit_dir.glob("*.sv")):
            lines = path.read_text().splitlines()
            for number, klass, start, end in scan_file(path, unit_dir.name):
                line = lines[number - 1]
                pool.append({
                    "unit": unit_dir.name,
                    "file": str(path.relative_to(ROOT)),
                    "line": number,
                    "class": klass,
                    "text": line,
                    "region": (start, end),
                })
    return pool


def mutate(entry):
    line = entry["text"]
    start, end = entry["region"]
    code_end = len(strip_comments([line])[0])
    end = min(end, code_end)
    operator, region = apply_operator(line[start:end])
    if operator is None:
        return None, None
    return operator, (line[:start] + region + line[end:]).strip()


# DRAW
def random_source(path):
    with path.open("wb") as handle:
        for counter in range(1 << 15):
            handle.write(hashlib.sha256(f"{SEED}:{counter}".encode()).digest())


def shuffled(keys, source, scratch):
    listing = scratch / "pool.txt"
    listing.write_text("".join(f"{key}\n" for key in keys))
    out = subprocess.run(["shuf", f"--random-source={source}", str(listing)],
                         check=True, capture_output=True, text=True).stdout
    return out.split()


def read_table(path):
    rows, comments = [], []
    for line in path.read_text().splitlines():
        if line.startswith("#"):
            comments.append(line)
        elif line.startswith("id\t"):
            continue
        elif line.strip():
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows, comments


def write_table(path, rows, notes):
    out = HEADER + ["\t".join(COLUMNS)]
    out += ["\t".join(str(row.get(c, "")) for c in COLUMNS) for row in rows]
    out += notes
    path.write_text("\n".join(out) + "\n")


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL faults into the mutant table.")
    parser.add_argument("--active", nargs="*", default=[],
                        help="units whose own test passes; their rows start as ready")
    parser.add_argument("--add", type=int, default=0,
                        help="add this many rows of each class to an existing table")
    parser.add_argument("--add-control", type=int, default=None, help="control rows to add")
    parser.add_argument("--add-datapath", type=int, default=None, help="datapath rows to add")
    parser.add_argument("--units", nargs="*", default=[],
                        help="draw only from the lines of these units")
    parser.add_argument("--files", nargs="*", default=[],
                        help="draw only from the lines of these files (paths from the repository root)")
    parser.add_argument("--lines", nargs="*", default=[],
                        help="draw only from these line ranges, each FILE:FIRST-LAST")
    parser.add_argument("--scratch", default=str(ROOT / "build" / "mutants" / "draw"))
    parser.add_argument("--list", action="store_true", help="print the eligible lines only")
    args = parser.parse_args()

    pool = eligible_lines()
    if args.units:
        unknown = sorted(set(args.units) - set(UNIT_TESTS))
        if unknown:
            sys.exit(f"no such unit: {' '.join(unknown)}")
        pool = [entry for entry in pool if entry["unit"] in args.units]
    if args.files:
        missing = sorted(set(args.files) - {entry["file"] for entry in pool})
        if missing:
            sys.exit(f"no eligible lines in: {' '.join(missing)}")
        pool = [entry for entry in pool if entry["file"] in args.files]
    if args.lines:
        ranges = []
        for item in args.lines:
            match = re.fullmatch(r"(.+):(\d+)-(\d+)", item)
            if not match:
                sys.exit(f"line range not FILE:FIRST-LAST: {item}")
            ranges.append((match.group(1), int(match.group(2)), int(match.group(3))))
        pool = [entry for entry in pool
                if any(entry["file"] == name and first <= entry["line"] <= last
                       for name, first, last in ranges)]
        if not pool:
            sys.exit("no eligible lines in the ranges given")
    if args.list:
        for entry in pool:
            print(f"{entry['class']:8s} {entry['file']}:{entry['line']}: {entry['text'].strip()}")
        return 0

    adding = args.add or args.add_control is not None or args.add_datapath is not None
    if TABLE.exists() and not adding:
        sys.exit(f"{TABLE.relative_to(ROOT)} exists; later draws only add rows (--add N)")
    rows, comments = read_table(TABLE) if TABLE.exists() else ([], [])
    notes = [c for c in comments if c not in HEADER]
    per_class = {"control": PER_CLASS, "datapath": PER_CLASS}
    if adding:
        per_class = {"control": args.add if args.add_control is None else args.add_control,
                     "datapath": args.add if args.add_datapath is None else args.add_datapath}
    taken = {(row["file"], row["old"]) for row in rows}
    # Numbers of rows that left the table, as its comments record them, are
    # not drawn again
    gone = [int(number) for c in notes if re.match(r"# (left|removed)\b", c)
            for number in re.findall(r"\bm(\d+)\b", c)]
    next_id = 1 + max([int(row["id"][1:]) for row in rows] + gone, default=0)

    scratch = pathlib.Path(args.scratch)
    scratch.mkdir(parents=True, exist_ok=True)
    source = scratch / "random_source.bin"
    random_source(source)

    by_key = {f"{e['file']}:{e['line']}": e for e in pool}
    new_rows = []
    for klass in ("control", "datapath"):
        keys = [k for k, e in by_key.items() if e["class"] == klass]
        count = 0
        for key in shuffled(keys, source, scratch):
            if count == per_class[klass]:
                break
            entry = by_key[key]
            old = entry["text"].strip()
            if (entry["file"], old) in taken:
                continue
            operator, new = mutate(entry)
            if operator is None:
                notes.append(f"# redrawn: {key} ({klass}) has no operator that applies")
                continue
            taken.add((entry["file"], old))
            count += 1
            new_rows.append({
                "unit": entry["unit"], "file": entry["file"], "line": entry["line"],
                "class": klass, "operator": operator, "test": UNIT_TESTS[entry["unit"]],
                "state": "ready" if entry["unit"] in args.active else "pending",
                "old": old, "new": new, "note": "",
            })
        if count < per_class[klass]:
            sys.exit(f"only {count} {klass} lines could be drawn")

    new_rows.sort(key=lambda r: (r["file"], r["line"]))
    for row in new_rows:
        row["id"] = f"m{next_id:02d}"
        next_id += 1
    write_table(TABLE, rows + new_rows, notes)
    print(f"{len(new_rows)} rows added to {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

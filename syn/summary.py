#!/usr/bin/env python3
import re
import sys
from collections import Counter, deque
from pathlib import Path

FLIP_FLOP_LIMIT = 48000
WIDE_MULTIPLIER_LIMIT = 96
NARROW_BITS = 8

IDENTIFIER = r"(?:\\\S+ |[A-Za-z_$][\w$]*)"
LITERAL = re.compile(r"^\d*'s?[bdho][0-9a-fA-FxXzZ_]+$|^\d+$")
DECLARATION = re.compile(r"^\s*(?:\(\*.*?\*\)\s*)?(?:wire|reg|input|output|output reg)\s+(?:signed\s+)?(?:\[(\d+):(\d+)\]\s+)?(" + IDENTIFIER + r")\s*;")
PORT = re.compile(r"^\s*(?:input|output)\s+(?:reg\s+)?(?:signed\s+)?(?:\[(\d+):(\d+)\]\s+)?(" + IDENTIFIER + r")\s*[,)]?\s*$")
STATEMENT = re.compile(r"(?:assign|always @\*)?\s*(" + IDENTIFIER + r")\s*(\[[^\]]*\])?\s*<?=\s*(.*);")
NAME = re.compile(IDENTIFIER)
PARTS = "<parts>"


class Failure(Exception):
    pass


# FIGURES OF THE RUN
def read_figures(path):
    if not path.exists():
        raise Failure(f"{path} is missing")
    figures = {"flip_flops_in": {}, "macro": {}, "failing_endpoint": [], "estimated_path": []}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        key = words[0]
        try:
            if key == "flip_flops_in":
                figures[key][words[1]] = int(words[2])
            elif key == "macro":
                figures[key][words[1]] = int(words[2])
            elif key == "failing_endpoint":
                figures[key].append((float(words[1]), " ".join(words[2:])))
            elif key == "estimated_path":
                figures[key].append((float(words[1]), words[2], words[3]))
            elif key in ("flip_flops", "failing_endpoints"):
                figures[key] = int(words[1])
            else:
                figures[key] = float(words[1])
        except (IndexError, ValueError):
            raise Failure(f"{path}:{number}: cannot read '{line}'")
    for key in ("flip_flops", "area_um2", "clock_period_ps", "estimated_setup_slack_ps", "worst_setup_slack_ps",
                "total_negative_slack_ps", "failing_endpoints"):
        if key not in figures:
            raise Failure(f"{path}: no figure '{key}'")
    return figures


# MULTIPLIERS OF THE WORD-LEVEL NETLIST
def left_operand(line, end):
    """The operand that ends just before position end."""
    if line[end - 1] == "}":
        depth = 0
        for position in range(end - 1, -1, -1):
            depth += {"}": 1, "{": -1}.get(line[position], 0)
            if depth == 0:
                return line[position:end]
    match = re.search(r"(\\\S+ |[\w$']+)$", line[:end])
    if not match:
        raise Failure(f"cannot read the left operand of a product in '{line.strip()}'")
    return match.group(1)


def right_operand(line, start):
    match = re.match(r"(\\\S+ |[\w$']+)", line[start:])
    if not match:
        raise Failure(f"cannot read the right operand of a product in '{line.strip()}'")
    return match.group(1)


class Netlist:
    def __init__(self, path):
        if not path.exists():
            raise Failure(f"{path} is missing")
        self.width = {}
        self.driver = {}
        self.readers = {}
        self.products = []
        text = path.read_text()
        for line in text.splitlines():
            match = DECLARATION.match(line) or PORT.match(line)
            if match:
                msb, lsb, name = match.groups()
                self.width[name.strip()] = abs(int(msb) - int(lsb)) + 1 if msb else 1
                continue
            match = STATEMENT.search(line)
            if not match:
                continue
            target, select, expression = match.group(1).strip(), match.group(2), match.group(3)
            # A word driven in parts, or twice, is taken at its declared width
            if select or target in self.driver:
                self.driver[target] = PARTS
            else:
                self.driver[target] = expression.strip()
            for source in NAME.findall(expression):
                self.readers.setdefault(source.strip(), set()).add(target)
            for product in re.finditer(r" \* ", line):
                right = right_operand(line, product.end())
                scaling = bool(re.match(r"\s*[+-]:", line[product.end() + len(right):]))
                self.products.append((target, left_operand(line, product.start()), right, scaling))
        if not self.width:
            raise Failure(f"{path} declares no signals")
        if text.count(" * ") != len(self.products):
            raise Failure(f"{path}: {text.count(' * ')} products in the text, {len(self.products)} read")

    def operand_width(self, text, depth=0):
        """Bits that carry information, or None for a constant."""
        text = text.strip()
        if LITERAL.match(text):
            return None
        match = re.fullmatch(r"\$(?:un)?signed\((.*)\)", text)
        if match:
            return self.operand_width(match.group(1), depth)
        match = re.fullmatch(r"\{(.*)\}", text)
        if match:
            parts = [part.strip() for part in match.group(1).split(",")]
            while parts and re.fullmatch(r"\d+'[bdh]0+", parts[0]):
                parts.pop(0)
            widths = [self.operand_width(part, depth) for part in parts]
            if all(width is None for width in widths):
                return None
            return sum(int(part.split("'")[0]) if width is None else width
                       for part, width in zip(parts, widths))
        match = re.fullmatch(r"(?:\\\S+\s+|[\w$]+)\[(\d+)(?::(\d+))?\]", text)
        if match:
            return abs(int(match.group(1)) - int(match.group(2) or match.group(1))) + 1
        if not NAME.fullmatch(text + " " if text.startswith("\\") else text):
            raise Failure(f"cannot read the operand '{text}'")
        declared = self.width.get(text)
        if declared is None:
            raise Failure(f"no declaration of the operand '{text}'")
        source = self.driver.get(text)
        if source is None or source == PARTS or depth > 32:
            return declared
        if LITERAL.match(source):
            return None
        if re.fullmatch(r"(?:\$(?:un)?signed\()?(?:\\\S+|[\w$]+)\)?|\{[^{}]*\}", source):
            inner = self.operand_width(source, depth + 1)
            return None if inner is None else min(declared, inner)
        return declared

    def owner(self, name):
        """Top-level instance of the first named register that the product reaches."""
        queue = deque([name])
        seen = {name}
        while queue:
            current = queue.popleft()
            if current.startswith("\\") and "." in current:
                return current[1:].split(".")[0]
            for reader in self.readers.get(current, ()):
                if reader not in seen:
                    seen.add(reader)
                    queue.append(reader)
        return "(none)"


def count_multipliers(netlist):
    wide, narrow, constant, scaling = [], [], [], []
    for target, left, right, is_scaling in netlist.products:
        widths = (netlist.operand_width(left), netlist.operand_width(right))
        if None in widths:
            (scaling if is_scaling else constant).append((target, widths))
        elif min(widths) > NARROW_BITS:
            wide.append((target, widths))
        else:
            narrow.append((target, widths))
    return wide, narrow, constant, scaling


# SUMMARY
def main():
    run_folder = Path(sys.argv[1])
    lines = []
    missed = []
    try:
        figures = read_figures(run_folder / "figures.txt")
        netlist = Netlist(run_folder / "words.v")
        wide, narrow, constant, scaling = count_multipliers(netlist)
    except Failure as failure:
        print(f"synthesis summary failed: {failure}", file=sys.stderr)
        (run_folder / "summary.txt").write_text(f"FAILED: {failure}\n")
        return 1

    def verdict(ok, what):
        if not ok:
            missed.append(what)
        return "met" if ok else "MISSED"

    flip_flops = figures["flip_flops"]
    slack = figures["estimated_setup_slack_ps"]
    netlist_slack = figures["worst_setup_slack_ps"]
    period = figures["clock_period_ps"]
    lines.append(f"Flip-flops:                  {flip_flops} (limit {FLIP_FLOP_LIMIT}, "
                 f"{verdict(flip_flops <= FLIP_FLOP_LIMIT, 'flip-flops')})")
    either_wide = [entry for entry in narrow if max(entry[1]) > NARROW_BITS]
    lines.append(f"Multipliers wider than 8x8:  {len(wide)}, both operands over {NARROW_BITS} bits "
                 f"(limit {WIDE_MULTIPLIER_LIMIT}, {verdict(len(wide) <= WIDE_MULTIPLIER_LIMIT, 'multipliers')})")
    lines.append(f"Multipliers over 8 bits on either side: {len(wide) + len(either_wide)}, "
                 f"either operand over {NARROW_BITS} bits ({len(wide)} of them with both)")
    lines.append(f"Multipliers of 8 bits or less on one side: {len(narrow)}, "
                 f"{len(either_wide)} of them over {NARROW_BITS} bits on the other")
    lines.append(f"Constant multiplications (shifts and adds, not counted): {len(constant)}, "
                 f"and {len(scaling)} scaled part-select indexes")
    lines.append(f"Cell area:                   {figures['area_um2']:.1f} um2")
    lines.append(f"Clock period:                {period:.0f} ps ({1e6 / period:.1f} MHz)")
    lines.append(f"Worst setup slack:           {slack:.1f} ps with estimated wires, buffers and clock tree "
                 f"({verdict(slack >= 0, 'setup slack')})")
    lines.append(f"Unrepaired netlist:          worst {netlist_slack:.1f} ps, total "
                 f"{figures['total_negative_slack_ps']:.1f} ps over {figures['failing_endpoints']} endpoints "
                 f"(ideal clock, wide nets not buffered)")
    lines.append("")

    lines.append("Latest paths with estimated layout (slack in ps):")
    for path_slack, start, end in sorted(figures["estimated_path"]):
        lines.append(f"  {path_slack:9.1f}  {start} -> {end}")
    lines.append("")

    lines.append("Macros:")
    for macro, count in sorted(figures["macro"].items()):
        lines.append(f"  {macro:24s} {count}")
    if not figures["macro"]:
        lines.append("  none")
    lines.append("")

    lines.append("Worst endpoints of the unrepaired netlist (slack in ps):")
    for endpoint_slack, endpoint in figures["failing_endpoint"]:
        lines.append(f"  {endpoint_slack:9.1f}  {endpoint}")
    if not figures["failing_endpoint"]:
        lines.append("  none")
    lines.append("")

    lines.append("Flip-flops per top-level instance:")
    for instance, count in sorted(figures["flip_flops_in"].items(), key=lambda item: -item[1]):
        lines.append(f"  {instance:12s} {count:7d}")
    lines.append("")

    lines.append("Multipliers wider than 8x8 per top-level instance (operand bits):")
    owners = {}
    for target, widths in wide:
        owners.setdefault(netlist.owner(target), []).append(widths)
    for instance, shapes in sorted(owners.items()):
        shape_counts = Counter(f"{a}x{b}" for a, b in shapes)
        text = ", ".join(f"{count} of {shape}" for shape, count in sorted(shape_counts.items()))
        lines.append(f"  {instance:12s} {len(shapes):3d}  {text}")
    if not owners:
        lines.append("  none")
    lines.append("")

    lines.append("Result: " + ("all budgets met" if not missed else "MISSED " + ", ".join(missed)))
    text = "\n".join(lines) + "\n"
    (run_folder / "summary.txt").write_text(text)
    print(text, end="")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())

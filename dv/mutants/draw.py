#!/usr/bin/env python3
"""Draw one-line RTL mutants into dv/mutants/mutants.tsv."""

import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
OPERATORS = ROOT / "dv" / "mutants" / "operators.txt"
SEED = "bourges-vrc mutants"
EXCLUDED_FILES = {"bvr_pkg.sv", "bvr_top.sv"}
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "waiver"]

HEADER = """\
# Deliberate test bugs, planted one at a time in copies of the RTL under build/mutants/
# to measure the tests. They are never part of the product.
# Rows are drawn by dv/mutants/draw.py and only ever added. A row leaves only if it no longer
# builds or its line is gone. The test column is area/test, or area/* for every test of the area.
# A waiver, at most two in the table, gives the reason a survivor is accepted.
"""

# Units tested inside another unit's area
UNIT_AREAS = {
    "bvr_coef_bank": "compensator",
    "bvr_comp_pid": "compensator",
    "bvr_comp_derivative": "compensator",
    "bvr_comp_handback": "compensator",
    "bvr_dpwm_channel": "dpwm",
    "bvr_dpwm_ripple": "dpwm",
    "bvr_sync": "front_end",
    "bvr_rst_sync": "front_end",
    "bvr_load_line": "current_balance",
    "bvr_i2c_filter": "i2c_target",
    "bvr_telemetry": "regfile",
    "bvr_telemetry_channel": "regfile",
}

SKIP_START = re.compile(
    r"^(module|endmodule|input|output|inout|logic|localparam|parameter|typedef|import|function|"
    r"endfunction|always_ff|always_comb|generate|endgenerate|genvar|for|case|unique|endcase|"
    r"begin|end\b(?!\s+else)|default:|`|\.|\)|//)"
)
CONTROL_NAME = re.compile(
    r"valid|_en\b|enable|state|mode|flag|start|stop|req|done|arm|fault|hold|run|lost|seen|"
    r"busy|sat|skip|first|pending|lock|clear|refus|select|bank|active|driven|switch|good|"
    r"accept|reject|trip|latch|tag|preload|high|low|ok\b"
)
ASSIGNMENT = re.compile(r"^(assign\s+)?([\w.\[\]:+\-' ]+?)\s*(<=|=)(?!=)\s*(.*?);?$")
LOGIC_OPS = re.compile(r"==|!=|(?<![<>])[<>](?![<>])|&&|\|\||!|\?")
COUNTER_NAME = re.compile(r"count|timer|state|dwell|skip")
REGISTER_LOAD = re.compile(r"(\w+)_q\s*<=\s*\1_d;")
ARITHMETIC = re.compile(r" [+\-*] |>>|<<|'\(|\d'[sS]?[dDhH]")
ENUM_CONST = re.compile(r"\b[A-Z][A-Z0-9]*_[A-Z0-9_]+\b")
OPERAND = r"(?<=[\w)\]'] )"


def neighbour(value, width=None):
    if width is not None and value + 1 >= 1 << width:
        return value - 1
    return value + 1


def swap(pattern_a, text_a, pattern_b, text_b):
    def apply(zone, context):
        first = None
        for pattern, text in ((pattern_a, text_a), (pattern_b, text_b)):
            match = re.search(pattern, zone)
            if match and (first is None or match.start() < first[0].start()):
                first = (match, text)
        if first is None:
            return None
        match, text = first
        return zone[: match.start()] + text + zone[match.end() :]

    return apply


def sized_constant(zone, context):
    if context["in_reset"]:
        return None
    match = re.search(r"\b(\d+)'([sS]?)([dDhHbB])([0-9a-fA-F_]+)\b", zone)
    cast = re.search(r"'\((\d+)\)", zone)
    if match and (not cast or match.start() < cast.start()):
        width, signed, base, digits = match.groups()
        radix = {"d": 10, "h": 16, "b": 2}[base.lower()]
        value = neighbour(int(digits.replace("_", ""), radix), int(width))
        text = {10: str(value), 16: format(value, "x"), 2: format(value, "b")}[radix]
        replacement = f"{width}'{signed}{base}{text}"
        return zone[: match.start()] + replacement + zone[match.end() :]
    if cast:
        replacement = f"'({neighbour(int(cast.group(1)))})"
        return zone[: cast.start()] + replacement + zone[cast.end() :]
    return None


def reset_value(zone, context):
    if not context["in_reset"]:
        return None
    value = zone.strip().rstrip(";").strip()
    flips = {"'0": "'1", "'1": "'0", "1'b0": "1'b1", "1'b1": "1'b0"}
    if value in flips:
        return zone.replace(value, flips[value], 1)
    if re.fullmatch(r"\d+'[sS]?[dDhHbB][0-9a-fA-F_]+", value):
        return sized_constant(zone, dict(context, in_reset=False))
    return None


def bit_flip(zone, context):
    if context["in_reset"]:
        return None
    return swap(r"1'b1", "1'b0", r"1'b0", "1'b1")(zone, context)


def invert_if(zone, context):
    if not context["is_if"]:
        return None
    return f"!({zone})"


def drop_not(zone, context):
    match = re.search(r"!(?!=)(?=[\w(])", zone)
    if not match:
        return None
    return zone[: match.start()] + zone[match.end() :]


def arith_shift(zone, context):
    return zone.replace(">>>", ">>", 1) if ">>>" in zone else None


def stale_operand(zone, context):
    for match in re.finditer(r"\b(\w+)_d\b", zone):
        if f"{match.group(1)}_q" in context["names"]:
            return zone[: match.start()] + f"{match.group(1)}_q" + zone[match.end() :]
    return None


MUTATORS = {
    "lt_le": swap(r"(?<![<=!>])<=(?![=<])", "<", r"(?<![<])<(?![<=])", "<="),
    "gt_ge": swap(r"(?<![>=\-])>=", ">", r"(?<![>=\-|])>(?![>=])", ">="),
    "eq_ne": swap(r"(?<![=!])==(?!=)", "!=", r"!=(?!=)", "=="),
    "and_or": swap(r"&&", "||", r"\|\|", "&&"),
    "invert_if": invert_if,
    "drop_not": drop_not,
    "bit_flip": bit_flip,
    "reset_value": reset_value,
    "plus_minus": swap(OPERAND + r"\+(?= )", "-", OPERAND + r"-(?= )", "+"),
    "bitwise": swap(OPERAND + r"&(?= )", "|", OPERAND + r"\|(?= )", "&"),
    "arith_shift": arith_shift,
    "constant": sized_constant,
    "stale_operand": stale_operand,
}


def condition_span(line):
    """Return the span inside the parentheses of an if on this line."""
    match = re.match(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\(", line)
    if not match:
        return None
    depth = 0
    for index in range(match.end() - 1, len(line)):
        depth += {"(": 1, ")": -1}.get(line[index], 0)
        if depth == 0:
            return match.end(), index
    return None


def candidates(path):
    """Yield (line number, text, zone span, class, context) for every line worth mutating."""
    text = path.read_text()
    names = set(re.findall(r"\b\w+\b", text))
    in_checks = False
    in_reset = False
    for number, raw in enumerate(text.splitlines(), 1):
        line = raw.split("//", 1)[0].rstrip()
        stripped = line.strip()
        if stripped.startswith("`ifndef SYNTHESIS"):
            in_checks = True
        elif stripped.startswith("`endif"):
            in_checks = False
        if "rst_ni" in line:
            in_reset = stripped.startswith("if (!rst_ni")
            continue
        if re.match(r"^end\s+else\b", stripped) or stripped == "else":
            in_reset = False
        if re.match(r"^(always|assign)\b", stripped):
            in_reset = False
        if in_checks or not stripped or SKIP_START.match(stripped):
            continue

        context = {"in_reset": in_reset, "names": names, "is_if": False}
        span = condition_span(line)
        if span:
            context["is_if"] = True
            category = "control"
        else:
            body = stripped
            label = re.match(r"^[\w']+\s*:\s*(?!=)", body)
            if label:
                body = body[label.end() :]
            match = ASSIGNMENT.match(body)
            if not match or match.group(2).strip() in ("", "else"):
                continue
            target, rhs = match.group(2), match.group(4)

            # Enum members and plain register loads are left out. Reset values are drawn
            # only for control registers, since a data register's reset value is
            # overwritten before it is used and gives an equivalent mutant.
            if stripped.endswith(",") or re.fullmatch(r"[A-Z][A-Za-z0-9_]*", target.strip()):
                continue
            if REGISTER_LOAD.fullmatch(stripped):
                continue
            if in_reset and not (CONTROL_NAME.search(target) or COUNTER_NAME.search(target)):
                continue
            start = line.index(body) + match.start(4)
            span = (start, start + len(rhs))
            control = (
                in_reset
                or not ARITHMETIC.search(rhs)
                or LOGIC_OPS.search(rhs)
                or ENUM_CONST.search(rhs)
                or re.fullmatch(r"1'b[01]", rhs.strip())
            )
            category = "control" if control else "data"
        yield number, line, span, category, context


def mutants_of(line, span, context, operators):
    found = []
    zone = line[span[0] : span[1]]
    for name in operators:
        mutated = MUTATORS[name](zone, context)
        if mutated is not None and mutated != zone:
            found.append((name, line[: span[0]] + mutated + line[span[1] :]))
    return found


def random_source(label, size=1 << 16):
    """Write a reproducible byte stream for shuf --random-source."""
    stream = bytearray()
    counter = 0
    while len(stream) < size:
        stream += hashlib.sha256(f"{SEED}/{label}/{counter}".encode()).digest()
        counter += 1
    handle = tempfile.NamedTemporaryFile(prefix="bvr_shuf_", delete=False)
    handle.write(stream)
    handle.close()
    return handle.name


def shuffled(items, label):
    source = random_source(label)
    try:
        result = subprocess.run(
            ["shuf", f"--random-source={source}"],
            input="\n".join(items) + "\n",
            capture_output=True,
            text=True,
            check=True,
        )
    finally:
        Path(source).unlink()
    return result.stdout.split()


def builds(relative, number, new_line):
    """Lint the whole design with the mutant in place, as a check that it compiles."""
    with tempfile.TemporaryDirectory(prefix="bvr_draw_") as scratch:
        copy = Path(scratch)
        subprocess.run(["cp", "-r", str(ROOT / "rtl"), str(copy / "rtl")], check=True)
        target = copy / relative
        lines = target.read_text().splitlines(keepends=True)
        lines[number - 1] = new_line + "\n"
        target.write_text("".join(lines))
        result = subprocess.run(
            ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Irtl",
             "-f", "rtl/bvr.f", "--top-module", "bvr_top"],
            cwd=copy,
            capture_output=True,
        )
    return result.returncode == 0


def test_area(unit):
    area = UNIT_AREAS.get(unit, unit.removeprefix("bvr_"))
    if not (ROOT / "dv" / "unit" / area / "tb.f").is_file():
        area = "top"
    return f"{area}/*"


def read_table():
    if not TABLE.is_file():
        return []
    rows = []
    for raw in TABLE.read_text().splitlines():
        if raw.startswith("#") or not raw.strip() or raw.startswith("id\t"):
            continue
        rows.append(dict(zip(COLUMNS, raw.split("\t"))))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--control", type=int, default=15, help="control lines to draw")
    parser.add_argument("--data", type=int, default=15, help="data lines to draw")
    parser.add_argument("--add", action="store_true", help="add rows to an existing table")
    parser.add_argument("--dry-run", action="store_true", help="print rows, write nothing")
    parser.add_argument("--units", nargs="+", help="draw only from these modules (file stems)")
    args = parser.parse_args()

    existing = read_table()
    if existing and not args.add and not args.dry_run:
        print(f"{TABLE.relative_to(ROOT)} exists, rows can only be added (--add)")
        return 1

    operators = [
        line.split("\t")[0]
        for line in OPERATORS.read_text().splitlines()
        if line.strip() and not line.startswith("#")
    ]
    unknown = [name for name in operators if name not in MUTATORS]
    if unknown:
        print(f"operators without an implementation: {unknown}")
        return 1

    taken = {(row["file"], row["line"]) for row in existing}
    pool = {}
    for path in sorted((ROOT / "rtl").glob("bvr_*.sv")):
        if path.name in EXCLUDED_FILES or (args.units and path.stem not in args.units):
            continue
        relative = str(path.relative_to(ROOT))
        for number, line, span, category, context in candidates(path):
            if (relative, str(number)) in taken:
                continue
            options = mutants_of(line, span, context, operators)
            if options:
                pool[f"{relative}:{number}"] = (relative, number, line, category, options)

    wanted = {"control": args.control, "data": args.data}
    next_id = 1 + max((int(row["id"][1:]) for row in existing), default=0)
    rows = []
    for key in shuffled(sorted(pool), f"lines/{len(existing)}"):
        relative, number, line, category, options = pool[key]
        if wanted[category] == 0:
            continue
        names = shuffled([name for name, _ in options], f"operator/{key}")
        for name in names:
            new_line = dict(options)[name]
            if builds(relative, number, new_line):
                break
        else:
            continue
        unit = Path(relative).stem
        rows.append(
            [f"m{next_id:02d}", unit, relative, str(number), category, name,
             line.strip(), new_line.strip(), test_area(unit), "-"]
        )
        next_id += 1
        wanted[category] -= 1
        if not any(wanted.values()):
            break

    if any(wanted.values()):
        print(f"not enough candidate lines, still wanted {wanted}")
        return 1

    text = "\n".join("\t".join(row) for row in rows) + "\n"
    if args.dry_run:
        print(text, end="")
        return 0
    if not existing:
        TABLE.write_text(HEADER + "\t".join(COLUMNS) + "\n" + text)
    else:
        with open(TABLE, "a") as table:
            table.write(text)
    print(f"{len(rows)} rows written to {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

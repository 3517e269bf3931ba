#!/usr/bin/env python3
# Mutant draw

import argparse
import hashlib
import os
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = Path("dv/mutants/mutants.tsv")
UNITS = Path("dv/mutants/units.tsv")
COLUMNS = ["id", "unit", "class", "file", "line", "old", "new", "test", "waiver"]
HEADER = """\
# Deliberate one-line bugs for mutation testing, never part of the design. The
# run script dv/mutants/run.sh applies each row only to a copy of the tree in
# build/mutants/<id>/, whose named test must then fail. Rows are drawn by
# dv/mutants/draw.py and are never redrawn. A row leaves the table only when it
# does not build or its line is gone. A waiver gives the reason why a surviving
# mutant cannot be caught. A waiver that names its dv/mutants/equiv.sh command
# is an eqy proof, which run.sh repeats when MUTANT_PROOFS=1. Each block (RTL
# folder) has at most two waivers without a proof.
"""

RESET_IF = re.compile(r"^(end\s+)?(else\s+)?if\s*\(\s*[!~]\s*rst\w*_n\s*\)")
IF_LINE = re.compile(r"^(end\s+)?(else\s+)?if\s*\(")
SKIP_START = re.compile(
    r"^(?:(?:module|endmodule|import|export|package|endpackage|parameter|localparam|typedef|"
    r"input|output|inout|logic|wire|reg|bit|int|integer|genvar|function|endfunction|task|"
    r"endtask|always|always_ff|always_comb|always_latch|initial|final|for|foreach|generate|"
    r"endgenerate|case|casez|unique|unique0|priority|endcase|begin|end|else|assert|assume|"
    r"cover|return)\b|[.)(`$}{]|[A-Za-z_]\w*\s*#|(?!assign\b)[A-Za-z_]\w*\s+[A-Za-z_]\w*\s*[(;\[,=])"
)
CONTROL_TARGET = re.compile(
    r"(state|next|enable|_en$|valid|ready|busy|stall|hit|write|_we$|load|clear|start|done|"
    r"pop|push|full|empty|last|select|grant|request|ack|flag|armed|alarm|taken|active|error|"
    r"release|capture|match|accept|drop|update|commit)",
    re.IGNORECASE,
)
OPERAND_END = re.compile(r"[\w)\]']\s*$")


def shuffled(items, seed):
    """Permute items with shuf, reading its random bytes from a seeded stream."""
    if len(items) < 2:
        return list(items)
    stream = hashlib.shake_256(seed.encode()).digest(1 << 20)
    with tempfile.NamedTemporaryFile() as source:
        source.write(stream)
        source.flush()
        result = subprocess.run(["shuf", f"--random-source={source.name}"],
                                input="".join(f"{i}\n" for i in range(len(items))),
                                capture_output=True, text=True, check=True)
    return [items[int(index)] for index in result.stdout.split()]


def depth_map(text):
    """Nesting depth of parentheses and brackets at each character."""
    depth, bracket, depths = 0, 0, []
    for char in text:
        if char in "([{":
            depth += 1
            bracket += char == "["
        depths.append((depth, bracket))
        if char in ")]}":
            depth -= 1
            bracket -= char == "]"
    return depths


def matching_paren(text, start):
    level = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            level += 1
        elif text[index] == ")":
            level -= 1
            if level == 0:
                return index
    return None


def split_line(code):
    """Return (kind, region start, region end) of the expression to mutate."""
    match = IF_LINE.match(code)
    if match:
        opening = match.end() - 1
        closing = matching_paren(code, opening)
        if closing is None:
            return None
        return "if", opening + 1, closing
    body = code
    label = re.match(r"^[\w',\s]+:\s*(?!\s*begin\b)", code)
    offset = 0
    if label and "?" not in code[: label.end()]:
        offset = label.end()
        body = code[offset:]
    assign = re.match(r"^(assign\s+)?[\w.\[\]:+\-' ]+?\s*(<=|=)(?!=)", body)
    if not assign or not body.rstrip().endswith(";"):
        return None
    return "assign", offset + assign.end(), offset + len(body.rstrip()) - 1


def assignment_target(code):
    match = re.match(r"^(?:[\w',\s]+:\s*)?(?:assign\s+)?([\w.]+)", code)
    return match.group(1) if match else ""


def options_for(code, kind, start, end):
    """Every mutation of the region as (operator, new code)."""
    region = code[start:end]
    depths = depth_map(region)
    found = []

    def put(operator, position, length, text):
        new_region = region[:position] + text + region[position + length:]
        found.append((operator, code[:start] + new_region + code[end:]))

    def free(position):
        return depths[position][1] == 0

    # Invert the condition
    if kind == "if":
        found.append(("invert-condition", code[:start] + "!(" + region + ")" + code[end:]))
    question = [i for i, c in enumerate(region) if c == "?" and depths[i][0] == 0]
    if kind == "assign" and question:
        head = region[: question[0]].strip()
        lead = len(region) - len(region.lstrip())
        put("invert-condition", lead, len(region[: question[0]].rstrip()) - lead, f"!({head})")

    # Swap comparison and arithmetic operators
    for match in re.finditer(r"(?<![=!<>])(==|!=)(?!=)", region):
        if free(match.start()):
            put("swap-equality", match.start(), 2, "!=" if match.group() == "==" else "==")
    for match in re.finditer(r"(?<![<>=!-])(<=|>=|<|>)(?![<>=])", region):
        if free(match.start()):
            swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group()]
            put("swap-less", match.start(), len(match.group()), swap)
    for match in re.finditer(r"(?<![+\-])([+\-])(?![+\-:>=])", region):
        if free(match.start()) and OPERAND_END.search(region[: match.start()]):
            put("swap-add", match.start(), 1, "-" if match.group() == "+" else "+")
    for match in re.finditer(r"(&&|\|\|)", region):
        if free(match.start()):
            put("swap-logic", match.start(), 2, "||" if match.group() == "&&" else "&&")
    for match in re.finditer(r"(?<![&|~^])([&|])(?![&|])", region):
        if free(match.start()) and OPERAND_END.search(region[: match.start()]):
            put("swap-logic", match.start(), 1, "|" if match.group() == "&" else "&")

    # Change a constant by one
    for match in re.finditer(r"\b(\d+)'([dhb])([0-9a-fA-F_]+)\b", region):
        if not free(match.start()):
            continue
        width, base, digits = int(match.group(1)), match.group(2), match.group(3).replace("_", "")
        radix = {"d": 10, "h": 16, "b": 2}[base]
        value = int(digits, radix)
        value = value + 1 if value + 1 < (1 << width) else value - 1
        text = format(value, {"d": "d", "h": "x", "b": "b"}[base])
        put("change-constant", match.start(), len(match.group()), f"{width}'{base}{text}")
    for match in re.finditer(r"(?<!['\w])(\d+)(?![\w'])", region):
        if free(match.start()):
            put("change-constant", match.start(), len(match.group()), str(int(match.group()) + 1))

    # Drop one term of a conjunction
    terms = [m for m in re.finditer(r"\s*&&\s*", region) if depths[m.start()][0] == 0]
    if terms:
        first = terms[0]
        put("drop-term", 0, first.end(), region[: len(region) - len(region.lstrip())])

    # Stick a bit
    if kind == "if":
        found.append(("stick-bit", code[:start] + "1'b1" + code[end:]))
        found.append(("stick-bit", code[:start] + "1'b0" + code[end:]))
    else:
        value = region.strip()
        control = CONTROL_TARGET.search(assignment_target(code))
        if control:
            put("stick-bit", 0, len(region), " '0")
            put("stick-bit", 0, len(region), " '1")
        else:
            literal = re.fullmatch(r"'([01])|(\d+'[dhb])?([0-9a-fA-F_]+)", value)
            low_bit = None
            if literal:
                low_bit = int(literal.group(1) or int(literal.group(3).replace("_", ""), {
                    "d": 10, "h": 16, "b": 2}[(literal.group(2) or "'d")[-1]]) & 1)
            if low_bit != 1:
                put("stick-bit", 0, len(region), f" ({value}) | 1'b1")
            if low_bit != 0:
                put("stick-bit", 0, len(region), f" ({value}) & ~1'b1")

    return [(operator, new) for operator, new in found if new != code]


def candidates(path, unit):
    """Lines of one file that can be mutated, with their class."""
    lines = path.read_text().splitlines()
    found = []
    skipping = []
    reset_depth = 0
    for number, line in enumerate(lines, 1):
        code = line.split("//", 1)[0].strip()
        directive = re.match(r"^`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", code)
        if directive:
            word, name = directive.groups()
            if word in ("ifdef", "ifndef"):
                relevant = name == "DMP_SRAM_MACROS"
                skipping.append((relevant, relevant and word == "ifdef"))
            elif word in ("else", "elsif") and skipping:
                relevant, skip = skipping[-1]
                skipping[-1] = (relevant, relevant and not skip)
            elif word == "endif" and skipping:
                skipping.pop()
            continue
        if any(skip for _, skip in skipping) or not code:
            continue

        # Track the reset branch, whose data values nothing observes
        in_reset = reset_depth > 0
        for word in re.findall(r"\b(begin|end)\b", code) if reset_depth else []:
            reset_depth += 1 if word == "begin" else -1
            if reset_depth == 0:
                break
        if RESET_IF.match(code):
            reset_depth = 1 if re.search(r"\bbegin\b", code) else 0
            continue

        if not IF_LINE.match(code) and SKIP_START.match(code):
            continue
        shape = split_line(code)
        if not shape:
            continue
        kind, start, end = shape
        options = options_for(code, kind, start, end)
        if not options:
            continue
        control = kind == "if" or "?" in code[start:end] or bool(
            CONTROL_TARGET.search(assignment_target(code)))
        if in_reset and not control:
            continue
        found.append({"unit": unit, "file": str(path), "line": number, "code": code,
                      "text": line.strip(), "class": "control" if control else "data",
                      "options": options})
    return found


def rtl_files(file_list):
    files = []
    for word in Path(file_list).read_text().split():
        if word.endswith((".sv", ".v")) and not word.startswith(("+", "-")):
            files.append(Path(word))
    return files


def read_table():
    if not TABLE.exists():
        return []
    rows = []
    for line in TABLE.read_text().splitlines():
        if not line or line.startswith("#") or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return rows


def write_table(rows):
    with open(TABLE, "w") as table:
        table.write(HEADER)
        table.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            table.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def builds(candidate, new_code, top, file_list):
    """Check with a Verilator lint run that the mutated design still elaborates."""
    with tempfile.TemporaryDirectory() as work:
        shutil.copytree("rtl", Path(work) / "rtl")
        target = Path(work) / candidate["file"]
        lines = target.read_text().splitlines(keepends=True)
        original = lines[candidate["line"] - 1]
        lines[candidate["line"] - 1] = original.replace(candidate["code"], new_code, 1)
        target.write_text("".join(lines))
        result = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint",
                                 "-Wno-style", "--top-module", top, "-f", file_list],
                                cwd=work, capture_output=True, text=True)
        return result.returncode == 0


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL mutants into the table.")
    parser.add_argument("--count", type=int, help="rows to add (default: up to --total)")
    parser.add_argument("--total", type=int, default=30,
                        help="rows to reach over the files of --list")
    parser.add_argument("--units", nargs="*", help="draw only from these units")
    parser.add_argument("--seed", default="durant-map", help="seed of the random stream")
    parser.add_argument("--top", default="dmp_top", help="top module for the build check")
    parser.add_argument("--list", default="rtl/dmp.f", help="RTL file list of that top")
    parser.add_argument("--dry-run", action="store_true", help="print the rows only")
    args = parser.parse_args()

    os.chdir(ROOT)
    shutil.which("shuf") or sys.exit("draw: shuf is not installed")

    # Read the unit map and the table
    tests = {}
    for line in UNITS.read_text().splitlines():
        fields = line.split("\t")
        if line.startswith("#") or len(fields) < 2 or fields[0] == "unit":
            continue
        tests[fields[0]] = fields[1]
    rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    block_files = {str(path) for path in rtl_files(args.list)}
    block = [row for row in rows if row["file"] in block_files]
    wanted = set(args.units or tests)
    unknown = wanted - set(tests)
    if unknown:
        sys.exit(f"draw: units not in {UNITS}: {' '.join(sorted(unknown))}")

    # Collect candidate lines
    pool = []
    for path in rtl_files(args.list):
        if path.stem in wanted and path.exists():
            pool += [c for c in candidates(path, path.stem) if (c["file"], c["text"]) not in taken]
    count = args.count if args.count is not None else args.total - len(block)
    if count <= 0:
        print(f"draw: the table already has {len(block)} rows of {args.list}")
        return 0
    print(f"draw: {len(pool)} candidate lines in {len({c['unit'] for c in pool})} units")

    # Split the draw between control and data lines of this block
    have = {kind: sum(row["class"] == kind for row in block) for kind in ("control", "data")}
    share = {"control": (len(block) + count + 1) // 2 - have["control"]}
    share["control"] = max(0, min(count, share["control"]))
    share["data"] = count - share["control"]
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    added = []
    for kind in ("control", "data"):
        lines = [c for c in pool if c["class"] == kind]
        order = shuffled(lines, f"{args.seed}/{kind}/{len(block)}")
        for candidate in order:
            if share[kind] == 0:
                break
            # Pick the operator first, then where it applies
            place = f"{args.seed}/{candidate['file']}:{candidate['line']}"
            operators = sorted({operator for operator, _ in candidate["options"]})
            choice = None
            for operator in shuffled(operators, place):
                spots = [new for name, new in candidate["options"] if name == operator]
                choice = next((new for new in shuffled(spots, f"{place}/{operator}")
                               if builds(candidate, new, args.top, args.list)), None)
                if choice:
                    break
            if not choice:
                continue
            new_code = choice
            new_text = candidate["text"].replace(candidate["code"], new_code, 1)
            added.append({"id": f"m{next_id:03d}", "unit": candidate["unit"], "class": kind,
                          "file": candidate["file"], "line": candidate["line"],
                          "old": candidate["text"], "new": new_text,
                          "test": tests.get(candidate["unit"], "-") or "-", "waiver": ""})
            print(f"draw: m{next_id:03d} {kind:<7} {operator:<16} "
                  f"{candidate['file']}:{candidate['line']}")
            next_id += 1
            share[kind] -= 1
        if share[kind] and kind == "control":
            print(f"draw: {share[kind]} control rows short, drawn from data lines instead")
            share["data"] += share[kind]
        elif share[kind]:
            print(f"draw: {share[kind]} data rows short, no candidate line is left")

    if not args.dry_run:
        write_table(rows + added)
    print(f"draw: added {len(added)} rows, {args.list} has {len(block) + len(added)} "
          f"and the table {len(rows) + len(added)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

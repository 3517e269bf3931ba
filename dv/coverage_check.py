#!/usr/bin/env python3
# Coverage target check

import argparse
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

POINT_PREFIX = "__vlAnonCG_"
# Blocks by the folder of their covergroup sources. Durant-MAP uses the shared folders of
# dv/, and every other block its own dv/<block>/ folder. The blocks listed in EXPECTED
# must have cover points in the data.
SHARED_FOLDERS = ("tb", "tests", "model", "checkers", "unit")
BLOCK_NAMES = {"hsr": "HSR/PRP engine", "tc": "transparent-clock engine"}
EXPECTED = ("Durant-MAP", "HSR/PRP engine", "transparent-clock engine")
RECORD = re.compile(r"^C '(.*)' (\d+)$")
BRANCH_LINE_POINTS = ("case", "elsif", "if", "else")


def fail(text):
    print(f"coverage: {text}")
    return 1


def read_exclusions(path, errors):
    exclusions = []
    if not path.exists():
        errors.append(f"{path} does not exist")
        return exclusions
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        words = text.split(None, 2)
        if len(words) < 3 or words[0] not in ("point", "line"):
            errors.append(f"{path}:{number}: expected 'point <name> <reason>' or "
                          f"'line <file>:<line> <reason>'")
            continue
        kind, name, reason = words
        if kind == "line" and not re.match(r"^rtl/\S+:\d+$", name):
            errors.append(f"{path}:{number}: '{name}' is not an rtl/ file and line number")
            continue
        exclusions.append({"kind": kind, "name": name, "reason": reason, "origin": f"{path}:{number}",
                           "used": 0})
    return exclusions


def block_of(source):
    parts = source.split("/")
    if len(parts) < 3 or parts[0] != "dv":
        return None
    if parts[1] in SHARED_FOLDERS:
        return "Durant-MAP"
    return BLOCK_NAMES.get(parts[1], f"dv/{parts[1]}")


def block_of_rtl(source):
    """Block of an RTL file by its folder, Durant-MAP for rtl/ and its shared folders."""
    parts = source.split("/")
    if len(parts) > 2 and parts[1] in BLOCK_NAMES:
        return BLOCK_NAMES[parts[1]]
    return "Durant-MAP"


def rtl_folder(block):
    for folder, name in BLOCK_NAMES.items():
        if name == block:
            return f"rtl/{folder}/"
    return "rtl/"


def read_data(path, errors):
    points = defaultdict(int)
    point_blocks = {}
    branches = defaultdict(int)
    for number, raw in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if raw.startswith("#") or not raw.strip():
            continue
        match = RECORD.match(raw)
        if not match:
            errors.append(f"{path}:{number}: cannot parse the line")
            continue
        fields = {}
        for item in match.group(1).split("\x01"):
            key, _, value = item.partition("\x02")
            fields[key] = value
        count = int(match.group(2))

        # Covergroup bins, named without the class prefix Verilator adds
        if fields.get("t") == "covergroup":
            name = fields.get("h", "")
            if name.startswith(POINT_PREFIX):
                name = name[len(POINT_PREFIX):]
            block = block_of(fields.get("f", ""))
            if not block:
                errors.append(f"{path}:{number}: cover point {name} of no known block")
                continue
            if point_blocks.setdefault(name, block) != block:
                errors.append(f"{path}:{number}: cover point {name} is in two blocks")
                continue
            points[name] += count

        # RTL branches, merged over instances and benches by source position. Verilator files
        # the arms of case, else-if chains and some if statements as line points, so they
        # are taken from those too.
        elif (fields.get("f", "").startswith("rtl/") and
              (fields.get("t") == "branch" or
               (fields.get("t") == "line" and fields.get("o") in BRANCH_LINE_POINTS))):
            if not fields.get("l", "").isdigit():
                errors.append(f"{path}:{number}: branch without a line number")
                continue
            key = (fields["f"], int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
            branches[key] += count
    return points, point_blocks, branches


def read_lines(path, errors):
    lines = defaultdict(int)
    source = None
    for number, raw in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if raw.startswith("SF:"):
            source = raw[3:] if raw[3:].startswith("rtl/") else None
        elif raw.startswith("end_of_record"):
            source = None
        elif source and raw.startswith("DA:"):
            parts = raw[3:].split(",")
            if len(parts) < 2 or not parts[0].isdigit() or not parts[1].isdigit():
                errors.append(f"{path}:{number}: cannot parse the line")
                continue
            lines[(source, int(parts[0]))] += int(parts[1])
    return lines


def point_excluded(name, exclusions):
    for exclusion in exclusions:
        pattern = exclusion["name"].replace("[", "[[]")
        if exclusion["kind"] == "point" and fnmatch.fnmatchcase(name, pattern):
            exclusion["used"] += 1
            return True
    return False


def line_excluded(source, line, exclusions):
    for exclusion in exclusions:
        if exclusion["kind"] == "line" and exclusion["name"] == f"{source}:{line}":
            exclusion["used"] += 1
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description="Check line, branch and functional coverage.")
    parser.add_argument("--info", required=True, type=Path, help="merged lcov file")
    parser.add_argument("--data", required=True, type=Path, help="merged Verilator coverage data")
    parser.add_argument("--exclusions", required=True, type=Path, help="exclusion list")
    parser.add_argument("--minimum", type=float, default=90.0, help="line and branch target in %%")
    parser.add_argument("--block", action="append", choices=list(EXPECTED),
                        help="check only this block (repeatable, default: every block)")
    args = parser.parse_args()

    errors = []
    for path in (args.info, args.data):
        if not path.exists():
            return fail(f"{path} does not exist")
    exclusions = read_exclusions(args.exclusions, errors)
    print(f"coverage: {len(exclusions)} exclusions in {args.exclusions}")
    print(f"coverage: reading {args.data} and {args.info}")
    points, point_blocks, branches = read_data(args.data, errors)
    lines = read_lines(args.info, errors)
    blocks = list(dict.fromkeys(args.block or EXPECTED + tuple(sorted(set(point_blocks.values())))))
    if args.block:
        print(f"coverage: checking only {', '.join(blocks)}")

    # RTL lines and branches of each block, by the folder of the source
    for block in (block for block in blocks if block in EXPECTED):
        block_lines = {key: count for key, count in lines.items() if block_of_rtl(key[0]) == block}
        block_branches = {key: count for key, count in branches.items()
                          if block_of_rtl(key[0]) == block}
        kept_lines = {key: count for key, count in block_lines.items()
                      if not line_excluded(key[0], key[1], exclusions)}
        kept_branches = {key: count for key, count in block_branches.items()
                         if not line_excluded(key[0], key[1], exclusions)}
        lines_hit = sum(count > 0 for count in kept_lines.values())
        branches_hit = sum(count > 0 for count in kept_branches.values())
        folder = rtl_folder(block)
        print(f"coverage: {block} {folder} lines {lines_hit} of {len(kept_lines)} "
              f"({percent(lines_hit, len(kept_lines)):.1f}%), "
              f"{len(block_lines) - len(kept_lines)} excluded")
        print(f"coverage: {block} {folder} branches {branches_hit} of {len(kept_branches)} "
              f"({percent(branches_hit, len(kept_branches)):.1f}%), "
              f"{len(block_branches) - len(kept_branches)} excluded")
        if not kept_lines:
            errors.append(f"no {block} lines in the coverage data")
        elif percent(lines_hit, len(kept_lines)) < args.minimum:
            errors.append(f"{block} line coverage is below {args.minimum:.0f}%")
        if not kept_branches:
            errors.append(f"no {block} branches in the coverage data")
        elif percent(branches_hit, len(kept_branches)) < args.minimum:
            errors.append(f"{block} branch coverage is below {args.minimum:.0f}%")

    # Cover points of each block with their hit counts, by covergroup
    for block in blocks:
        groups = defaultdict(list)
        for name in sorted(name for name in points if point_blocks[name] == block):
            groups[name.split(".", 1)[0]].append(name)
        missed = []
        total = 0
        excluded = 0
        print(f"coverage: {block} cover points")
        for group in sorted(groups):
            kept = [name for name in groups[group] if not point_excluded(name, exclusions)]
            hit = sum(points[name] > 0 for name in kept)
            print(f"coverage:   {group:<18} {hit:>4} of {len(kept):>4}")
            for name in groups[group]:
                note = "" if name in kept else " (excluded)"
                print(f"coverage:     {name[len(group) + 1:]:<44} {points[name]:>9}{note}")
            missed += [name for name in kept if points[name] == 0]
            total += len(kept)
            excluded += len(groups[group]) - len(kept)
        print(f"coverage: {block} cover points {total - len(missed)} of {total} hit, "
              f"{excluded} excluded")
        for name in missed:
            print(f"coverage: not hit: {name}")
        if not groups:
            errors.append(f"no {block} cover points in the coverage data")
        if missed:
            errors.append(f"{len(missed)} {block} cover points not hit")

    # Every exclusion must match something. A run of some blocks only leaves the others'
    # exclusions unchecked, which it reports.
    for exclusion in exclusions:
        if exclusion["used"]:
            continue
        if exclusion["kind"] == "line":
            owner = block_of_rtl(exclusion["name"])
        else:
            group = exclusion["name"].split(".", 1)[0]
            owner = next((point_blocks[name] for name in points if name.split(".", 1)[0] == group),
                         None)
        if args.block and owner not in blocks:
            print(f"coverage: {exclusion['origin']}: exclusion {exclusion['name']} not checked, "
                  f"its block is not in this run")
        else:
            errors.append(f"{exclusion['origin']}: exclusion {exclusion['name']} matches nothing")

    for error in errors:
        print(f"coverage: {error}")
    print("coverage: failed" if errors else "coverage: passed")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the RTL from merged Verilator coverage data."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).absolute().parents[2]

BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
COVER_MACRO = re.compile(r"`ASU_COVER\(\s*(\w+)")
PROCEDURAL = re.compile(r"\b(always|always_ff|always_comb|always_latch|initial)\b")
EXCLUSION = re.compile(r"^(\S+)\s+(\d+)(?:-(\d+))?\s+(\S.*)$")


def rtl_files(file_list):
    files = []
    for raw in (ROOT / file_list).read_text().splitlines():
        word = raw.split("//", 1)[0].strip()
        if word and not word.startswith(("+", "-")) and word.startswith("rtl/"):
            files.append(word)
    return files


def parse_data(path, errors):
    """Points keyed by file, line, column, kind and comment, with the highest count seen."""
    points = {}
    for number, raw in enumerate(path.read_text(encoding="latin-1").splitlines(), start=1):
        if not raw.strip() or raw.startswith("#"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", raw)
        fields = {}
        if match:
            for part in match[1].split("\x01")[1:]:
                key, _, value = part.partition("\x02")
                fields[key] = value
        try:
            kind = fields["page"].split("/", 1)[0]
            file = Path(fields["f"])
            if file.is_absolute() and file.is_relative_to(ROOT):
                file = file.relative_to(ROOT)
            key = (str(file), int(fields["l"]), int(fields["n"]), kind, fields["o"])
            lines = set()
            for span in fields.get("S", fields["l"]).split(","):
                low, _, high = span.partition("-")
                lines.update(range(int(low), int(high or low) + 1))
        except (KeyError, ValueError):
            errors.append(f"{path}:{number}: unparsed record")
            continue
        count, seen = points.get(key, (0, set()))
        points[key] = (max(count, int(match[2])), seen | lines)
    return points


def parse_exclusions(path, files, errors):
    ranges = defaultdict(list)
    for number, raw in enumerate((ROOT / path).read_text().splitlines(), start=1):
        text = raw.split("#", 1)[0].strip()
        if not text:
            continue
        match = EXCLUSION.match(text)
        if not match:
            errors.append(f"{path}:{number}: expected '<file> <line>[-<line>] <reason>'")
        elif match[1] not in files:
            errors.append(f"{path}:{number}: {match[1]} is not an RTL file of the build")
        else:
            low = int(match[2])
            high = int(match[3] or low)
            ranges[match[1]].append([low, high, f"{path}:{number}", False])
    return ranges


def excluded(ranges, file, line):
    hit = False
    for entry in ranges.get(file, []):
        if entry[0] <= line <= entry[1]:
            entry[3] = True
            hit = True
    return hit


def unit_of(file):
    return Path(file).stem.split("_")[1]


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", help="merged coverage data file")
    parser.add_argument("--files", default="rtl/asu_top.f", help="file list of the RTL")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--target", type=float, default=90.0,
                        help="percent of lines and of branches")
    args = parser.parse_args()

    if not Path(args.data).is_file():
        sys.exit(f"error: {args.data} is missing")
    errors = []
    files = rtl_files(args.files)
    points = parse_data(Path(args.data), errors)
    ranges = parse_exclusions(args.exclusions, set(files), errors)

    # Line counts take the lowest count of the blocks that hold the line
    line_count = defaultdict(dict)
    branches = defaultdict(lambda: [0, 0])
    for (file, line, _, kind, comment), (count, lines) in points.items():
        if file not in files or kind not in ("v_line", "v_branch"):
            continue
        if comment not in ("cond_then", "cond_else"):
            for number in lines:
                if not excluded(ranges, file, number):
                    line_count[file][number] = min(count, line_count[file].get(number, count))
        if comment in BRANCH_KINDS and not excluded(ranges, file, line):
            branches[file][0] += count > 0
            branches[file][1] += 1

    # Cover points of the RTL, by file and name
    covers = []
    for file in files:
        source = (ROOT / file).read_text()
        for match in COVER_MACRO.finditer(source):
            line = source.count("\n", 0, match.start()) + 1
            if excluded(ranges, file, line):
                continue
            counts = [count for (f, _, _, kind, name), (count, _) in points.items()
                      if f == file and kind == "v_user" and name == match[1]]
            covers.append((file, match[1], max(counts) if counts else None))

    # Every file with procedural code must have data
    rows = defaultdict(lambda: [0, 0, 0, 0])
    no_code = []
    low_files = []
    for file in files:
        has_code = PROCEDURAL.search((ROOT / file).read_text()) is not None
        if file not in line_count and file not in branches:
            if has_code:
                errors.append(f"{file}: no coverage data, so no bench reaches it")
            else:
                no_code.append(Path(file).name)
            continue
        counts = [sum(count > 0 for count in line_count[file].values()), len(line_count[file]),
                  *branches[file]]
        rows[unit_of(file)] = [a + b for a, b in zip(rows[unit_of(file)], counts)]
        if min(percent(counts[0], counts[1]), percent(counts[2], counts[3])) < args.target:
            low_files.append((file, counts))

    for file, entries in ranges.items():
        for low, high, where, used in entries:
            if not used:
                errors.append(f"{where}: {file} {low}-{high} excludes no coverage point")

    print(f"{'unit':<10} {'lines':>13} {'%':>6}  {'branches':>13} {'%':>6}")
    total = [0, 0, 0, 0]
    for unit in sorted(rows):
        row = rows[unit]
        total = [a + b for a, b in zip(total, row)]
        print(f"{unit:<10} {row[0]:>6}/{row[1]:<6} {percent(row[0], row[1]):>6.1f}  "
              f"{row[2]:>6}/{row[3]:<6} {percent(row[2], row[3]):>6.1f}")
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    print(f"{'total':<10} {total[0]:>6}/{total[1]:<6} {line_percent:>6.1f}  "
          f"{total[2]:>6}/{total[3]:<6} {branch_percent:>6.1f}")

    for file, counts in low_files:
        print(f"under {args.target:.0f}%: {file} lines {percent(counts[0], counts[1]):.1f}, "
              f"branches {percent(counts[2], counts[3]):.1f}")
    if no_code:
        print(f"without procedural code: {', '.join(no_code)}")
    hit = sum(1 for _, _, count in covers if count)
    print(f"cover points: {hit} of {len(covers)} hit")
    for file, name, count in covers:
        if count is None:
            errors.append(f"{file}: cover point {name} has no data")
        elif count == 0:
            errors.append(f"{file}: cover point {name} was never hit")

    if line_percent < args.target:
        errors.append(f"line coverage {line_percent:.1f}% is under {args.target:.0f}%")
    if branch_percent < args.target:
        errors.append(f"branch coverage {branch_percent:.1f}% is under {args.target:.0f}%")
    for error in errors:
        print(f"error: {error}", file=sys.stderr)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())

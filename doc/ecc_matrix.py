#!/usr/bin/env python3
"""Write the check matrix of the object record code, or check the written files."""

import argparse
import sys
from itertools import combinations
from pathlib import Path

ROOT = Path(__file__).absolute().parents[1]
PACKAGE = ROOT / "rtl" / "asu_ecc_pkg.sv"
TABLE = ROOT / "doc" / "ecc_matrix.rst"
CASES = ROOT / "dv" / "tests" / "cases" / "ecc_matrix.txt"

DATA_BITS = 116
CHECK_BITS = 8
PAIRS_PER_ROW = 4


def weight_vectors(weight):
    return sorted(sum(1 << bit for bit in bits) for bits in combinations(range(CHECK_BITS), weight))


# Hsiao columns. The 56 vectors of weight 3 and the 56 of weight 5 give 112
# columns, so the last four data bits take weight 7. We leave out the weight-7
# vectors that miss check bits 4 to 7, so each of those rows covers 60 data bits
# and each of rows 0 to 3 covers 59.
def data_columns():
    sevens = [vector for vector in weight_vectors(7) if (~vector & 0xFF) < 0x10]
    columns = weight_vectors(3) + weight_vectors(5) + sevens
    assert len(columns) == DATA_BITS and len(set(columns)) == DATA_BITS
    assert all(bin(column).count("1") % 2 == 1 and column not in (0, 1, 2, 4, 8, 16, 32, 64, 128)
               for column in columns)
    return columns


def row_weights(columns):
    return [sum((column >> row) & 1 for column in columns) for row in range(CHECK_BITS)]


def binary(vector):
    return format(vector, f"0{CHECK_BITS}b")


def package_text(columns):
    lines = [
        "// Check matrix of the object record code, written by doc/ecc_matrix.py",
        "",
        "package asu_ecc_pkg;",
        "",
        "  // Column of data bit i, with check bit j in bit j",
        f"  parameter int unsigned EccTableWidth = {DATA_BITS};",
        "  parameter logic [EccTableWidth-1:0][7:0] EccColumn = {",
    ]
    for index in reversed(range(DATA_BITS)):
        comma = "," if index else ""
        lines.append(f"    8'b{binary(columns[index])}{comma}  // {index}")
    lines += ["  };", "", "endpackage", ""]
    return "\n".join(lines)


def table_text(columns):
    rule = "  ".join(["========  ========"] * PAIRS_PER_ROW)
    header = "  ".join(["Data bit  Column  "] * PAIRS_PER_ROW).rstrip()
    lines = [
        ".. Written by doc/ecc_matrix.py, which is the source of this table.",
        "",
        rule,
        header,
        rule,
    ]
    for first in range(0, DATA_BITS, PAIRS_PER_ROW):
        cells = [f"{index:<8}  {binary(columns[index])}"
                 for index in range(first, min(first + PAIRS_PER_ROW, DATA_BITS))]
        lines.append("  ".join(cells))
    lines.append(rule)
    weights = row_weights(columns)
    groups = {}
    for row, weight in enumerate(weights):
        groups.setdefault(weight, []).append(row)
    counts = [f"check bits {rows[0]} to {rows[-1]} each cover {weight}"
              for weight, rows in sorted(groups.items())]
    lines += [
        "",
        "A column is written with check bit 7 on the left. Counted by rows,",
        ", and ".join(counts) + " data bits.",
        "",
    ]
    return "\n".join(lines)


def cases_text(columns):
    lines = [
        "# Check matrix of the object record code, written by doc/ecc_matrix.py",
        f"# codeword position and its column, check bit 7 first. Positions 0 to {DATA_BITS - 1}",
        f"# are the data bits and {DATA_BITS} to {DATA_BITS + CHECK_BITS - 1} the check bits.",
    ]
    lines += [f"{index} {binary(column)}" for index, column in enumerate(columns)]
    lines += [f"{DATA_BITS + bit} {binary(1 << bit)}" for bit in range(CHECK_BITS)]
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", action="store_true",
                        help="fail when a written file differs from what this script writes")
    args = parser.parse_args()

    columns = data_columns()
    outputs = {
        PACKAGE: package_text(columns),
        TABLE: table_text(columns),
        CASES: cases_text(columns),
    }
    stale = []
    for path, text in outputs.items():
        if args.check:
            if not path.is_file() or path.read_text() != text:
                stale.append(path.relative_to(ROOT))
        else:
            path.parent.mkdir(parents=True, exist_ok=True)
            path.write_text(text)
    for path in stale:
        print(f"error: {path} differs from doc/ecc_matrix.py", file=sys.stderr)
    if args.check and not stale:
        print("ecc matrix: every written file matches doc/ecc_matrix.py")
    return 1 if stale else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Draw mutant lines from the unit RTL and append them to the mutant table."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

# Fixed fault operators, tried in this order on a drawn line. Each is a
# regular expression and its replacement; the first one that matches wins.
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("drop-not", r"!(?=[A-Za-z_(])", ""),
    ("drop-invert", r"~(?=[A-Za-z_(])", ""),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("plus-to-minus", r"(?<=[\w)\]]) \+ (?=[\w(])", " - "),
    ("minus-to-plus", r"(?<=[\w)\]]) - (?=[\w(])", " + "),
    ("lt-to-le", r"(?<=[\w)\]]) < (?=[\w(])", " <= "),
    ("gt-to-ge", r"(?<=[\w)\]]) > (?=[\w(])", " >= "),
    ("bitand-to-bitor", r"(?<=[\w)\]]) & (?=[\w(~])", " | "),
    ("bitor-to-bitand", r"(?<=[\w)\]]) \| (?=[\w(~])", " & "),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|head|tail|busy|full|empty|credit|issue|grant|recall|"
    r"flush|quota|cooldown|pending|hold|held|clear|ack|idle|\bif\b|case"
)

SKIP = re.compile(
    r"^\s*(//|`|import|module|endmodule|parameter|localparam|typedef|input|output|"
    r"logic|assert|cover|\w+\s*:\s*assert|\$)"
)


def candidates(path):
    """Yield (line number, text) of lines that carry logic an operator can change."""
    in_assert = False
    open_parens = 0
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        stripped = text.strip()
        if "ifndef SYNTHESIS" in stripped:
            in_assert = True
        if in_assert:
            if stripped.startswith("`endif"):
                in_assert = False
            continue
        code = stripped.split("//")[0]

        # An assertion macro or property can run over several lines
        if open_parens > 0 or "ASU_" in stripped or re.match(r"(\w+\s*:\s*)?(assert|cover)\b", stripped):
            open_parens = max(0, open_parens + code.count("(") - code.count(")"))
            continue
        if not stripped or SKIP.match(stripped):
            continue
        if any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
            yield number, text


def changed_lines(path, commit):
    """Numbers of the lines of path that were added or changed since commit."""
    diff = subprocess.run(["git", "diff", "-U0", commit, "--", str(path)],
                          capture_output=True, text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start = int(match[1])
        numbers.update(range(start, start + int(match[2] or 1)))
    return numbers


def mutate(text):
    code, _, comment = text.partition("//")
    for name, pattern, replacement in OPERATORS:
        if re.search(pattern, code):
            new_code = re.sub(pattern, replacement, code, count=1)
            return name, new_code + ("//" + comment if comment else "")
    return None, None


def shuf(lines, count, seed, work):
    """Draw with coreutils shuf, seeded so the draw can be repeated."""
    source = subprocess.run(
        ["openssl", "enc", "-aes-128-ctr", "-pass", f"pass:{seed}", "-nosalt", "-pbkdf2"],
        input=b"\0" * 65536,
        capture_output=True,
        check=True,
    ).stdout
    source_file = work / "random_source.bin"
    source_file.parent.mkdir(parents=True, exist_ok=True)
    source_file.write_bytes(source)
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source_file}"],
        input="\n".join(lines) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--seed", required=True)
    parser.add_argument("--unit", action="append", required=True,
                        help="FILE[,FILE]=BENCH:TEST, a unit's files and the test that runs its mutants")
    parser.add_argument("--per-unit", type=int, default=3)
    parser.add_argument("--first", choices=("control", "data"), default="control",
                        help="class of the first drawn line; the classes then alternate")
    parser.add_argument("--changed-since", metavar="COMMIT",
                        help="draw only from lines added or changed since this commit")
    parser.add_argument("--work", default="build/mutants")
    args = parser.parse_args()

    table = Path(args.table)
    rows = table.read_text().splitlines() if table.exists() else []
    notice = [
        "# Deliberate test bugs. Each row is a one-line fault that run.py applies to a copy",
        "# of the tree, never to the product, to show that its test catches it.",
    ]
    header = "id\tfile\tline\tclass\toperator\told\tnew\ttest\twaiver"
    if not rows:
        rows = notice + [header]
    body = [row for row in rows if not row.startswith("#")][1:]
    # Rows that left the table keep their numbers retired
    next_id = max((int(row.split("\t")[0][1:]) for row in body), default=0) + 1
    taken = {(row.split("\t")[1], row.split("\t")[2]) for row in body}

    control_turn = args.first == "control"
    for unit in args.unit:
        file_names, test = unit.split("=")
        pool = {"control": [], "data": []}
        for file_name in file_names.split(","):
            changed = changed_lines(file_name, args.changed_since) if args.changed_since else None
            for number, text in candidates(Path(file_name)):
                if (file_name, str(number)) in taken or (changed is not None and number not in changed):
                    continue
                kind = "control" if CONTROL_WORDS.search(text) else "data"
                pool[kind].append(f"{file_name}:{number}")
        for turn in range(args.per_unit):
            kind = "control" if control_turn else "data"
            if not pool[kind]:
                kind = "data" if kind == "control" else "control"
            drawn = shuf(pool[kind], 1, f"{args.seed}-{file_names}-{turn}", Path(args.work))
            if not drawn:
                sys.exit(f"no candidate line left in {file_names}")
            pool[kind].remove(drawn[0])
            file_name, number = drawn[0].rsplit(":", 1)
            number = int(number)
            text = Path(file_name).read_text().splitlines()[number - 1]
            operator, new_text = mutate(text)
            rows.append("\t".join([
                f"M{next_id:02d}", file_name, str(number), kind, operator,
                text.strip(), new_text.strip(), test, "",
            ]))
            next_id += 1
            control_turn = not control_turn

    table.write_text("\n".join(rows) + "\n")
    print(f"{next_id - 1} mutants in {table}")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test."""

import argparse
import os
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
WORK = ROOT / "build" / "mutants"
TEST_TIMEOUT = 600
PROOF_TIMEOUT = 1200


def read_table(path):
    lines = [line for line in path.read_text().splitlines() if not line.startswith("#")]
    names = lines[0].split("\t")
    return [dict(zip(names, line.split("\t"))) for line in lines[1:] if line.strip()]


def find_seed(bench, test):
    bench_dir = ROOT / "dv" / ("tb" if bench == "top" else f"unit/{bench}")
    for line in (bench_dir / "tests.list").read_text().splitlines():
        fields = line.split("#")[0].split()
        if fields and fields[0] == test:
            return fields[1], [f for f in fields[2:] if f.startswith("+")]
    raise LookupError(f"{test} not in {bench_dir}/tests.list")


def run_mutant(row):
    start = time.monotonic()
    name, verdict, note = apply_and_run(row)
    return name, verdict, f"{time.monotonic() - start:.0f} s"


def apply_and_run(row):
    name = row["id"]
    bench, test = row["test"].split(":")
    copy = WORK / name
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for folder in ("rtl", "dv", "sw"):
        shutil.copytree(ROOT / folder, copy / folder,
                        ignore=shutil.ignore_patterns("mutants"))

    # Apply the fault to its line, which must still hold the old text
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return name, "LINE-GONE", ""
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    top = "tb_top" if bench == "top" else f"tb_{bench}"
    bench_dir = "dv/tb" if bench == "top" else f"dv/unit/{bench}"
    build = subprocess.run(
        ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal",
         "--x-assign", "unique", "--x-initial", "unique", "-Irtl",
         "-f", f"{bench_dir}/files.f", "--top-module", top,
         "-Mdir", "obj", "-j", "2",
         # The C++ file groups of make test, so unchanged objects come from its cache
         "--output-groups", "4",
         # Benches build without C++ optimization, as in make test, because g++
         # takes minutes on their coroutines and the runs are short
         "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"],
        cwd=copy, capture_output=True, text=True)
    (copy / "build.log").write_text(build.stdout + build.stderr)
    if build.returncode != 0:
        return name, "NO-BUILD", ""

    seed, plusargs = find_seed(bench, test)
    try:
        sim = subprocess.run(
            [f"obj/V{top}", f"+test={test}", f"+seed={seed}",
             f"+verilator+seed+{seed}", "+verilator+rand+reset+2", *plusargs],
            cwd=copy, capture_output=True, text=True, timeout=TEST_TIMEOUT)
    except subprocess.TimeoutExpired:
        return name, "TIMEOUT", ""
    log = sim.stdout + sim.stderr
    (copy / "sim.log").write_text(log)
    passed = (sim.returncode == 0 and "TEST PASSED" in log and "TEST FAILED" not in log
              and "%Error" not in log and "Assertion failed" not in log)
    if not passed:
        return name, "KILLED", ""
    return name, prove_equivalent(row, copy), ""


def prove_equivalent(row, copy):
    """A survivor with an eqy script is checked against the unchanged file."""
    script = ROOT / "dv" / "mutants" / "eqy" / f"{row['id']}.eqy"
    if not script.exists():
        return "SURVIVED"
    work = copy / "eqy"
    work.mkdir()
    shutil.copy(ROOT / row["file"], work / "gold.sv")
    shutil.copy(copy / row["file"], work / "gate.sv")
    shutil.copy(script, work / "proof.eqy")
    # An undecided proof leaves the mutant a survivor
    try:
        proof = subprocess.run(["eqy", "-f", "proof.eqy"], cwd=work, capture_output=True, text=True,
                               timeout=PROOF_TIMEOUT)
    except subprocess.TimeoutExpired:
        (work / "eqy.log").write_text(f"no result after {PROOF_TIMEOUT} s\n")
        return "SURVIVED"
    (work / "eqy.log").write_text(proof.stdout + proof.stderr)
    proved = proof.returncode == 0 and "DONE (PASS" in proof.stdout + proof.stderr
    return "EQUIVALENT" if proved else "SURVIVED"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.tsv"))
    parser.add_argument("-j", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--work", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--only", metavar="ID[,ID]", help="run only these rows")
    args = parser.parse_args()

    global WORK
    WORK = Path(args.work).resolve()

    rows = read_table(Path(args.table))
    if args.only:
        wanted = args.only.split(",")
        missing = set(wanted) - {row["id"] for row in rows}
        if missing:
            sys.exit(f"not in the mutant table: {', '.join(sorted(missing))}")
        rows = [row for row in rows if row["id"] in wanted]
    if not rows:
        sys.exit("mutant table is empty")
    WORK.mkdir(parents=True, exist_ok=True)
    # The top bench takes several times longer to build than a unit bench, so its
    # mutants start first and the unit benches fill the other workers
    order = sorted(rows, key=lambda row: not row["test"].startswith("top:"))
    with ThreadPoolExecutor(max_workers=args.j) as pool:
        verdicts = dict(zip((row["id"] for row in order), pool.map(run_mutant, order)))
    results = [verdicts[row["id"]] for row in rows]

    waived = {row["id"]: row["waiver"] for row in rows if row.get("waiver")}
    if len(waived) > 2:
        sys.exit("more than two waived mutants")
    killed = failed = 0
    for (name, verdict, took), row in zip(results, rows):
        note = ""
        if verdict in ("KILLED", "EQUIVALENT"):
            killed += 1
        elif verdict == "SURVIVED" and name in waived:
            note = f"waived: {waived[name]}"
        else:
            failed += 1
        print(f"{name:4} {row['file']}:{row['line']:5} {row['test']:28} {verdict:10} {took:>6} {note}")
    print(f"mutants: {killed} killed or proved equivalent, {len(rows) - killed} not, "
          f"{len(waived)} waived")
    print(f"{killed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()

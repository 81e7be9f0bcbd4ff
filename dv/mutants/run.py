#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test."""

import argparse
import fnmatch
import os
import shutil
import signal
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
WORK = ROOT / "build" / "mutants"
TEST_TIMEOUT = 600
PROOF_TIMEOUT = 1200

sys.path.insert(0, str(ROOT / "dv"))
from run_tests import (  # noqa: E402
    DEFAULT_BUILD_SECONDS, DEFAULT_TEST_SECONDS, MemoryGuard, build_commands, build_gigabytes,
    load_times, run_command, stop_running)

# Bench builds take the options of make test, so that unchanged objects come from its cache
OPTIONS = {"opt": "-O0", "plain": []}
BUILD_JOBS = 2
BUILD_TIMEOUT = 1800

# A build waits until its peak compile memory fits, counted as in make test. Eight top
# bench mutants built at once took far more than the machine had.
MEMORY = threading.Condition()
GUARD = MemoryGuard()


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
    spent = [0.0]
    name, verdict, _ = apply_and_run(row, spent)

    # Only the logs are kept, since a build of the top bench takes 0.8 GB
    shutil.rmtree(WORK / name / "obj", ignore_errors=True)
    return name, verdict, time.monotonic() - start, spent[0]


def apply_and_run(row, spent):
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
    coverage = not any(fnmatch.fnmatchcase(bench, plain) for plain in OPTIONS["plain"])
    if not build_mutant(copy, bench, f"{bench_dir}/files.f", top, coverage, spent):
        return name, "NO-BUILD", ""

    seed, plusargs = find_seed(bench, test)
    with (copy / "sim.log").open("w+") as handle:
        status, used, _ = run_command(
            [f"obj/V{top}", f"+test={test}", f"+seed={seed}",
             f"+verilator+seed+{seed}", "+verilator+rand+reset+2", *plusargs],
            copy, handle, TEST_TIMEOUT)
        spent[0] += used
        handle.seek(0)
        log = handle.read()
    if status is None:
        return name, "TIMEOUT", ""
    passed = (status == 0 and "TEST PASSED" in log and "TEST FAILED" not in log
              and "%Error" not in log and "Assertion failed" not in log)
    if not passed:
        return name, "KILLED", ""
    return name, prove_equivalent(row, copy, spent), ""


def build_mutant(copy, bench, files, top, coverage, spent):
    gigabytes = build_gigabytes(bench, BUILD_JOBS)
    with MEMORY:
        while not GUARD.fits(gigabytes):
            MEMORY.wait(timeout=5)
        GUARD.start(copy, gigabytes)
    try:
        start = time.monotonic()
        status = 1
        with (copy / "build.log").open("w") as log:
            for command in build_commands(files, top, "obj", BUILD_JOBS, OPTIONS["opt"], coverage):
                log.write(" ".join(command) + "\n")
                log.flush()
                left = BUILD_TIMEOUT - (time.monotonic() - start)
                status, used, _ = run_command(command, copy, log, max(left, 1))
                spent[0] += used
                if status != 0:
                    break
        return status == 0
    finally:
        with MEMORY:
            GUARD.end(copy)
            MEMORY.notify_all()


def prove_equivalent(row, copy, spent):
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
    with (work / "eqy.log").open("w+") as handle:
        status, used, _ = run_command(["eqy", "-f", "proof.eqy"], work, handle, PROOF_TIMEOUT)
        spent[0] += used
        if status is None:
            handle.write(f"no result after {PROOF_TIMEOUT} s\n")
            return "SURVIVED"
        handle.seek(0)
        proved = status == 0 and "DONE (PASS" in handle.read()
    return "EQUIVALENT" if proved else "SURVIVED"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.tsv"))
    parser.add_argument("-j", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--work", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--only", metavar="ID[,ID]", help="run only these rows")
    parser.add_argument("--opt", default="-O0", help="C++ optimization level, as in make test")
    parser.add_argument("--coverage-exclude", default="",
                        help="benches that make test builds without coverage, comma separated")
    args = parser.parse_args()
    signal.signal(signal.SIGINT, stop_running)
    signal.signal(signal.SIGTERM, stop_running)
    OPTIONS["opt"] = args.opt
    OPTIONS["plain"] = args.coverage_exclude.split(",")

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

    # Longest first. Verilating the top bench takes most of a mutant's time, so its mutants
    # lead, and the others follow by the times of their bench's build and test.
    build_times, test_times = load_times()

    def seconds(row):
        bench, test = row["test"].split(":")
        runs = [value for (where, name, _), value in test_times.items()
                if (where, name) == (bench, test)]
        return build_times.get(bench, DEFAULT_BUILD_SECONDS) + max(runs, default=DEFAULT_TEST_SECONDS)

    order = sorted(rows, key=lambda row: (not row["test"].startswith("top:"), -seconds(row)))
    with ThreadPoolExecutor(max_workers=args.j) as pool:
        verdicts = dict(zip((row["id"] for row in order), pool.map(run_mutant, order)))
    results = [verdicts[row["id"]] for row in rows]

    waived = {row["id"]: row["waiver"] for row in rows if row.get("waiver")}
    if len(waived) > 2:
        sys.exit("more than two waived mutants")
    killed = failed = 0
    for (name, verdict, took, spent), row in zip(results, rows):
        note = ""
        if verdict in ("KILLED", "EQUIVALENT"):
            killed += 1
        elif verdict == "SURVIVED" and name in waived:
            note = f"waived: {waived[name]}"
        else:
            failed += 1
        print(f"{name:4} {row['file']}:{row['line']:5} {row['test']:28} {verdict:10} {took:4.0f} s "
              f"{spent:4.0f} s CPU {note}".rstrip())
    print(f"mutants: {killed} killed or proved equivalent, {len(rows) - killed} not, "
          f"{len(waived)} waived")
    print(f"mutants: {sum(result[3] for result in results):.0f} s of CPU time")
    print(f"{killed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()

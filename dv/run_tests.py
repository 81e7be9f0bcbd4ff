#!/usr/bin/env python3
"""Build every testbench with Verilator and run the tests in its tests.list."""

import argparse
import fnmatch
import heapq
import itertools
import os
import re
import subprocess
import sys
import threading
import time
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).absolute().parents[1]
TIMES = ROOT / "dv" / "test_times.txt"

BUILD_TIMEOUT = 1800

# Seconds assumed for a build or test that has no row in the times table
DEFAULT_BUILD_SECONDS = 120.0
DEFAULT_TEST_SECONDS = 10.0

# Builds start only while the sum of their peak compile memory stays within the budget,
# to leave room for the tests on a 24 GB machine. Each job of a bench counts the peak of
# its largest compile at -O0. The benches not named here peak at 1 GB or less.
BUILD_MEMORY_GB = 20
PEAK_GB_PER_JOB = {"group": 1.8, "top": 1.3, "reduced": 1.3, "ingress": 1.5}
DEFAULT_PEAK_GB_PER_JOB = 1.0

# Coverage makes the largest compile of the top bench grow from 1.3 to 2.3 GB, so coverage
# builds count that much more
COVERAGE_PEAK_FACTOR = 1.8

# Unit benches build at this niceness, so the compiles of the top-level benches, the
# longest path of a run, get the cores first
LOW_PRIORITY = 10

# Verilator groups the C++ files by its job count unless told otherwise. The mutant
# builds use the same groups, whatever the job counts, so they can take every
# unchanged object from the compiler cache of make test. Four is what the large
# benches got on eight cores, and finer groups cost more compile time.
OUTPUT_GROUPS = 4

TEST_NAME = re.compile(r"^[A-Za-z0-9_][A-Za-z0-9_.-]*$")
METRIC = re.compile(
    r"^METRIC\s+(?P<name>\S+)\s+(?P<value>\S+)\s+(?P<unit>\S+)\s+target\s+"
    r"(?P<op><=|>=|==|<|>)\s+(?P<target>\S+)\s+(?P<verdict>PASS|FAIL)$"
)
PASSED = re.compile(r"\bTEST PASSED\b")
FAILED = re.compile(r"\bTEST FAILED\b")
SIM_ERROR = re.compile(r"%Error|%Fatal|Assertion failed")

COMPARE = {
    "<=": lambda value, target: value <= target,
    ">=": lambda value, target: value >= target,
    "==": lambda value, target: value == target,
    "<": lambda value, target: value < target,
    ">": lambda value, target: value > target,
}


@dataclass
class Test:
    bench: str
    name: str
    seed: int
    xfail: bool = False
    plusargs: list = field(default_factory=list)
    result: str = ""
    reason: str = ""
    seconds: float = 0.0
    metrics: list = field(default_factory=list)


@dataclass
class Bench:
    name: str
    folder: Path
    top: str
    tests: list
    errors: list
    unit: bool = False
    seconds: float = 0.0


def shown(path):
    try:
        return str(path.relative_to(ROOT))
    except ValueError:
        return str(path)


def find_benches():
    benches = []
    if (ROOT / "dv" / "tb").is_dir():
        benches.append(("top", ROOT / "dv" / "tb"))
    if (ROOT / "dv" / "reduced").is_dir():
        benches.append(("reduced", ROOT / "dv" / "reduced"))
    if (ROOT / "dv" / "group").is_dir():
        benches.append(("group", ROOT / "dv" / "group"))
    unit_root = ROOT / "dv" / "unit"
    if unit_root.is_dir():
        benches += [(folder.name, folder) for folder in sorted(unit_root.iterdir()) if folder.is_dir()]
    names = [name for name, _ in benches]
    duplicates = sorted({name for name in names if names.count(name) > 1})
    if duplicates:
        sys.exit(f"error: bench names used twice: {' '.join(duplicates)}")
    return benches


def parse_tests_list(bench, path):
    tests = []
    errors = []
    seen = set()
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        words = raw.split("#", 1)[0].split()
        if not words:
            continue
        where = f"{shown(path)}:{number}"
        if len(words) < 2:
            errors.append(f"{where}: expected '<test-name> <seed> [xfail] [+plusarg ...]'")
            continue
        name, seed, rest = words[0], words[1], words[2:]
        xfail = bool(rest) and rest[0] == "xfail"
        if xfail:
            rest = rest[1:]
        if not TEST_NAME.match(name):
            errors.append(f"{where}: bad test name '{name}'")
        elif not seed.isdigit() or not 0 < int(seed) < 2**31:
            # Verilator draws a random seed for +verilator+seed+0
            errors.append(f"{where}: seed '{seed}' is not an integer from 1 to 2^31-1")
        elif any(not word.startswith("+") for word in rest):
            errors.append(f"{where}: '{' '.join(rest)}' is not 'xfail' followed by plusargs")
        elif (name, int(seed)) in seen:
            errors.append(f"{where}: test '{name}' with seed {seed} is listed twice")
        else:
            seen.add((name, int(seed)))
            tests.append(Test(bench, name, int(seed), xfail, rest))
    return tests, errors


def load_bench(name, folder):
    errors = []
    tests = []
    if not (folder / "files.f").is_file():
        errors.append(f"{shown(folder)}/files.f is missing")
    tests_list = folder / "tests.list"
    if tests_list.is_file():
        tests, list_errors = parse_tests_list(name, tests_list)
        errors += list_errors
        if not tests and not list_errors:
            errors.append(f"{shown(tests_list)} lists no test")
    else:
        errors.append(f"{shown(tests_list)} is missing")
    # A bench that reuses another bench's top module names it in top_module
    if (folder / "top_module").is_file():
        top = (folder / "top_module").read_text().strip()
    else:
        top = "tb_top" if name == "top" else f"tb_{name}"
    unit = folder.parent == ROOT / "dv" / "unit"
    return Bench(name, folder, top, tests, errors, unit)


def build_bench(bench, build, jobs, opt, coverage):
    out = build / bench.name
    out.mkdir(parents=True, exist_ok=True)
    command = [
        *([] if not bench.unit else ["nice", "-n", str(LOW_PRIORITY)]),
        "verilator", "--binary", "--timing", "--assert", "-Wno-fatal",
        "--x-assign", "unique", "--x-initial", "unique",
        "-Irtl", "-f", shown(bench.folder / "files.f"),
        "--top-module", bench.top, "--Mdir", str(out / "obj"), "-j", str(jobs),
        "--output-groups", str(OUTPUT_GROUPS),
        "-MAKEFLAGS", f"OPT_FAST={opt} OPT_SLOW={opt} OPT_GLOBAL={opt}",
    ]
    if coverage:
        command += ["--coverage-line", "--coverage-user", "dv/coverage/coverage.vlt"]
    log = out / "build.log"
    start = time.monotonic()
    with log.open("w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        try:
            status = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL, timeout=BUILD_TIMEOUT).returncode
        except subprocess.TimeoutExpired:
            return f"build ran past {BUILD_TIMEOUT} s, see {shown(log)}"
    if status != 0 or not (out / "obj" / f"V{bench.top}").is_file():
        return f"bench did not build (status {status}), see {shown(log)}"
    bench.seconds = time.monotonic() - start
    print(f"built {bench.name} in {bench.seconds:.0f} s", flush=True)
    return ""


def check_metric(line):
    match = METRIC.match(line)
    if not match:
        return f"cannot parse '{line}'"
    try:
        value = float(match["value"])
        target = float(match["target"])
    except ValueError:
        return f"non-numeric value in '{line}'"
    met = COMPARE[match["op"]](value, target)
    if met != (match["verdict"] == "PASS"):
        return f"METRIC {match['name']} says {match['verdict']} for {value} {match['op']} {target}"
    return "" if met else f"METRIC {match['name']} FAIL"


def judge(test, status, output):
    lines = output.splitlines()
    problems = []
    errors = [line.strip() for line in lines if SIM_ERROR.search(line)]
    if errors:
        problems.append(errors[0][:120])
    if any(FAILED.search(line) for line in lines):
        problems.append("TEST FAILED")
    if status != 0:
        problems.append(f"exit status {status}")
    for line in lines:
        if line.strip().startswith("METRIC"):
            test.metrics.append(line.strip())
            problem = check_metric(line.strip())
            if problem:
                problems.append(problem)
    if not any(PASSED.search(line) for line in lines):
        problems.append("no TEST PASSED")
    return problems


def settle(test, problems):
    if test.xfail:
        test.result = "XFAIL" if problems else "XPASS"
    else:
        test.result = "FAIL" if problems else "PASS"
    test.reason = "; ".join(problems)


def run_test(test, top, build, timeout, coverage):
    command = [
        str(build / test.bench / "obj" / f"V{top}"), f"+test={test.name}", f"+seed={test.seed}",
        f"+verilator+seed+{test.seed}", "+verilator+rand+reset+2", *test.plusargs,
    ]
    if coverage:
        data = build / "data" / f"{test.bench}.{test.name}.{test.seed}.dat"
        command.append(f"+verilator+coverage+file+{data}")
    start = time.monotonic()
    try:
        done = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              stdin=subprocess.DEVNULL, timeout=timeout)
        output = done.stdout.decode(errors="replace")
        problems = judge(test, done.returncode, output)
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace")
        problems = [f"killed after {timeout} s"]
    test.seconds = time.monotonic() - start
    log = build / "test" / f"{test.bench}.{test.name}.{test.seed}.log"
    log.write_text(" ".join(command) + "\n" + output)
    settle(test, problems)


def load_times():
    builds, tests = {}, {}
    if not TIMES.is_file():
        print(f"note: {shown(TIMES)} is missing, so builds and tests start in list order", flush=True)
        return builds, tests
    for number, raw in enumerate(TIMES.read_text().splitlines(), start=1):
        words = raw.split("#", 1)[0].split()
        if not words:
            continue
        try:
            if words[0] == "build" and len(words) == 3:
                builds[words[1]] = float(words[2])
                continue
            if words[0] == "test" and len(words) == 5:
                tests[(words[1], words[2], int(words[3]))] = float(words[4])
                continue
        except ValueError:
            pass
        sys.exit(f"error: {shown(TIMES)}:{number}: expected 'build <bench> <seconds>' "
                 f"or 'test <bench> <test> <seed> <seconds>'")
    return builds, tests


def save_times(builds, tests, benches, ran):
    for bench in benches:
        if bench.seconds:
            builds[bench.name] = bench.seconds
    for test in ran:
        if test.seconds:
            tests[(test.bench, test.name, test.seed)] = test.seconds

    # Rows of benches and tests no longer listed are dropped
    listed = [load_bench(name, folder) for name, folder in find_benches()]
    names = {bench.name for bench in listed}
    known = {(test.bench, test.name, test.seed) for bench in listed for test in bench.tests}
    lines = [
        "# Generated by dv/run_tests.py --save-times from the times of its own runs.",
        "# Seconds of each bench build and test. make test and make coverage start the",
        "# longest first, and a run that timed only some rows keeps the others.",
    ]
    lines += [f"build {name} {builds[name]:.0f}" for name in sorted(builds) if name in names]
    lines += [f"test {bench} {name} {seed} {tests[(bench, name, seed)]:.1f}"
              for bench, name, seed in sorted(tests) if (bench, name, seed) in known]
    TIMES.write_text("\n".join(lines) + "\n")
    print(f"times written to {shown(TIMES)}", flush=True)


def print_table(tests):
    header = ("bench", "test", "seed", "result", "time", "reason")
    rows = [(t.bench, t.name, str(t.seed or "-"), t.result, f"{t.seconds:.1f}", t.reason)
            for t in tests]
    widths = [max(len(row[i]) for row in rows + [header]) for i in range(5)]
    for row in [header] + rows:
        print("  ".join([row[i].ljust(widths[i]) for i in range(5)] + [row[5]]).rstrip())


def select(items, patterns, name):
    wanted = patterns.split(",")
    return [item for item in items if any(fnmatch.fnmatchcase(name(item), p) for p in wanted)]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build", help="build folder")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--bench", help="bench names or patterns, comma separated")
    parser.add_argument("--test", help="test names or patterns, comma separated")
    # g++ takes minutes to optimize the large coroutines of a timing testbench, while the
    # tests run for seconds, so benches are compiled without optimization by default.
    parser.add_argument("--opt", default="-O0", help="C++ optimization level of the benches")
    parser.add_argument("--timeout", type=int, default=int(os.environ.get("ASU_TEST_TIMEOUT", "600")),
                        help="seconds before a test is killed and failed")
    parser.add_argument("--exclude", help="bench names or patterns left out, comma separated")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and cover coverage, one data/<test>.dat per test")
    parser.add_argument("--save-times", action="store_true",
                        help=f"write the build and test times of this run into {shown(TIMES)}")
    args = parser.parse_args()
    if args.save_times and args.coverage:
        parser.error("--save-times takes the times of runs without coverage")

    build = (ROOT / args.build).resolve()
    (build / "test").mkdir(parents=True, exist_ok=True)
    for old in (build / "test").glob("*.log"):
        old.unlink()
    if args.coverage:
        (build / "data").mkdir(exist_ok=True)
        for old in (build / "data").glob("*.dat"):
            old.unlink()

    found = find_benches()
    if not found:
        sys.exit("error: no testbench found in dv/tb, dv/reduced or dv/unit")
    if args.bench:
        found = select(found, args.bench, lambda bench: bench[0])
        if not found:
            sys.exit(f"error: no bench matches '{args.bench}'")
    if args.exclude:
        left_out = select(found, args.exclude, lambda bench: bench[0])
        found = [bench for bench in found if bench not in left_out]
        if not found:
            sys.exit(f"error: every bench matches '{args.exclude}'")
    benches = [load_bench(name, folder) for name, folder in found]
    if args.test:
        for bench in benches:
            bench.tests = select(bench.tests, args.test, lambda test: test.name)
        if not any(bench.tests for bench in benches):
            sys.exit(f"error: no test matches '{args.test}'")
        benches = [bench for bench in benches if bench.tests]

    # Missing files and unreadable list lines count as failed entries
    tests = []
    for bench in benches:
        for error in bench.errors:
            print(f"error: {bench.name}: {error}", file=sys.stderr, flush=True)
            tests.append(Test(bench.name, "(bench)", 0, result="FAIL", reason=error))
        tests += bench.tests

    runnable = [bench for bench in benches if bench.tests and (bench.folder / "files.f").is_file()]
    for bench in benches:
        if bench not in runnable:
            for test in bench.tests:
                test.result, test.reason = "FAIL", "bench has no files.f"
    build_times, test_times = load_times()
    lock = threading.Condition()
    queue = []
    pending = sorted(runnable, key=lambda bench: (
        bench.unit, -build_times.get(bench.name, DEFAULT_BUILD_SECONDS)))
    building = {}
    tests_running = 0
    order = itertools.count()

    def reserved_cores():
        return sum(jobs for jobs, _, unit in building.values() if not unit)

    def build_and_queue(bench, jobs):
        try:
            problem = build_bench(bench, build, jobs, args.opt, args.coverage)
        except Exception as error:
            problem = f"build crashed: {error}"
        with lock:
            del building[bench.name]
            if problem:
                for test in bench.tests:
                    test.result, test.reason = "FAIL", problem
            else:
                for test in bench.tests:
                    seconds = test_times.get((test.bench, test.name, test.seed), DEFAULT_TEST_SECONDS)
                    heapq.heappush(queue, (-seconds, next(order), test, bench.top))
            lock.notify_all()
            if problem:
                print(f"error: {bench.name}: {problem}", file=sys.stderr, flush=True)

    # Tests of every built bench share one queue, longest first. A test starts only on
    # a core that the compiles of the top-level benches leave free.
    def run_tests():
        nonlocal tests_running
        while True:
            with lock:
                while not (queue and tests_running < args.jobs - reserved_cores()):
                    if not queue and not pending and not building:
                        return
                    lock.wait()
                _, _, test, top = heapq.heappop(queue)
                tests_running += 1
            try:
                run_test(test, top, build, args.timeout, args.coverage)
            except Exception as error:
                test.result, test.reason = "FAIL", f"runner crashed: {error}"
            with lock:
                tests_running -= 1
                lock.notify_all()
                print(f"{test.result:5}  {test.bench}/{test.name} seed {test.seed}  "
                      f"{test.seconds:.1f} s  {test.reason}".rstrip(), flush=True)

    workers = [threading.Thread(target=run_tests) for _ in range(args.jobs)]
    for worker in workers:
        worker.start()

    # Top-level benches build first with half the jobs each and unit benches with one,
    # unless a bench builds alone. Every build waits until its peak memory fits beside
    # the builds already running.
    with lock:
        while pending:
            memory = sum(gigabytes for _, gigabytes, _ in building.values())
            for bench in list(pending):
                if len(runnable) == 1:
                    jobs = args.jobs
                else:
                    jobs = 1 if bench.unit else max(1, args.jobs // 2)
                gigabytes = jobs * PEAK_GB_PER_JOB.get(bench.name, DEFAULT_PEAK_GB_PER_JOB)
                if args.coverage:
                    gigabytes *= COVERAGE_PEAK_FACTOR
                if building and memory + gigabytes > BUILD_MEMORY_GB:
                    continue
                pending.remove(bench)
                building[bench.name] = (jobs, gigabytes, bench.unit)
                memory += gigabytes
                threading.Thread(target=build_and_queue, args=(bench, jobs)).start()
            if pending:
                lock.wait()
    for worker in workers:
        worker.join()
    for test in tests:
        if not test.result:
            test.result, test.reason = "FAIL", "not run"

    if args.save_times:
        save_times(build_times, test_times, runnable, tests)

    with (build / "test" / "metrics.txt").open("w") as handle:
        for test in tests:
            for metric in test.metrics:
                handle.write(f"{test.bench} {test.name} {test.seed} {metric}\n")

    print()
    print_table(tests)

    metrics = [(test, metric) for test in tests for metric in test.metrics]
    if metrics:
        print()
        print("Metrics:")
        for test, metric in metrics:
            print(f"  {test.bench}/{test.name} seed {test.seed}: {metric}")

    known = [test for test in tests if test.result in ("XFAIL", "XPASS")]
    if known:
        print()
        print(f"Known issues ({len(known)} xfail, not counted below):")
        for test in known:
            note = test.reason if test.result == "XFAIL" else "passed, so the xfail mark can go"
            print(f"  {test.result}  {test.bench}/{test.name} seed {test.seed}: {note}")

    passed = sum(test.result == "PASS" for test in tests)
    failed = sum(test.result == "FAIL" for test in tests)
    print()
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not passed + len(known) else 0


if __name__ == "__main__":
    sys.exit(main())

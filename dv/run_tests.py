#!/usr/bin/env python3
"""Build every testbench with Verilator and run the tests in its tests.list."""

import argparse
import fnmatch
import hashlib
import itertools
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import threading
import time
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).absolute().parents[1]
TIMES = ROOT / "dv" / "test_times.txt"
TEST_INPUTS = ROOT / "dv" / "tests"

BUILD_TIMEOUT = 1800

# Seconds assumed for a build or test that has no row in the times table
DEFAULT_BUILD_SECONDS = 120.0
DEFAULT_TEST_SECONDS = 10.0

# Builds start only while the sum of their peak compile memory stays within the budget,
# to leave room for the tests on a 24 GB machine. A build counts its largest compile at -O0
# and 1 GB for each other job. The largest seen were 2.5 GB for the top bench with coverage
# and for the reduced bench without, and the kernel once ended a compile of the reduced
# bench at 3.3 GB. The benches not named here stay within 1 GB.
BUILD_MEMORY_GB = 20

# A build also needs that much memory free on the machine, beside what the builds started
# in the last minute may still take. A layout or synthesis run can hold most of the memory,
# and a build started beside it was killed by the kernel. A build that waits this long with
# none of ours running starts anyway.
MEMORY_SETTLE_SECONDS = 60
MEMORY_WAIT_SECONDS = 900
LARGEST_COMPILE_GB = {"group": 3.5, "top": 3.5, "reduced": 3.5, "csr": 2.5, "ingress": 2.0}
JOB_GB = 1.0

# Verilator groups the C++ files by its job count unless told otherwise. The mutant
# builds use the same groups, whatever the job counts, so they can take every
# unchanged object from the compiler cache of make test. With 16 groups instead of 4
# the top bench took 16 % more CPU time to compile from nothing (381 against 329 s),
# and a mutant of the doorbell port 25 s instead of 70 s. Without groups the first
# build took 842 s.
OUTPUT_GROUPS = 16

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
    kept: bool = False


@dataclass
class Bench:
    name: str
    folder: Path
    top: str
    tests: list
    errors: list
    unit: bool = False
    coverage: bool = False
    seconds: float = 0.0
    digest: str = ""
    key: str = ""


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


# Verilator's gate optimization took 87 of the 94 CPU seconds that the register bench
# took to verilate, once per build and once per mutant, so the benches are built with
# -fno-gate. We run the C++ make ourselves once Verilator has ended, because Verilator
# keeps its memory (1.2 GB for the top bench) for as long as a make that it starts runs.
def build_commands(files, top, obj, jobs, opt, coverage):
    """Verilator and make commands of a bench build, also used for the mutant builds."""
    verilate = [
        "verilator", "--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal", "-fno-gate",
        "--x-assign", "unique", "--x-initial", "unique",
        "-Irtl", "-f", files, "--top-module", top, "--Mdir", obj, "-j", str(jobs),
        "--output-groups", str(OUTPUT_GROUPS),
    ]
    if coverage:
        verilate += ["--coverage-line", "--coverage-user", "dv/coverage/coverage.vlt"]
    compile = ["make", "-C", obj, "-f", f"V{top}.mk", "-j", str(jobs),
               f"OPT_FAST={opt}", f"OPT_SLOW={opt}", f"OPT_GLOBAL={opt}"]
    return verilate, compile


def build_gigabytes(name, jobs):
    return LARGEST_COMPILE_GB.get(name, JOB_GB) + (jobs - 1) * JOB_GB


def available_gigabytes():
    try:
        for line in Path("/proc/meminfo").read_text().splitlines():
            if line.startswith("MemAvailable:"):
                return int(line.split()[1]) / 2**20
    except (OSError, ValueError, IndexError):
        pass
    return float("inf")


class MemoryGuard:
    """Lets builds start while their peak compile memory fits. The caller holds its own lock."""

    def __init__(self):
        self.running = {}
        self.waiting_since = None

    def fits(self, gigabytes):
        now = time.monotonic()
        budget = sum(size for size, _ in self.running.values())
        if self.running and budget + gigabytes > BUILD_MEMORY_GB:
            return False
        recent = sum(size for size, started in self.running.values()
                     if now - started < MEMORY_SETTLE_SECONDS)
        if available_gigabytes() >= gigabytes + recent:
            return True
        if self.running:
            return False
        if self.waiting_since is None:
            self.waiting_since = now
            print(f"note: waiting for {gigabytes:.1f} GB of free memory "
                  f"({available_gigabytes():.1f} GB available)", flush=True)
        return now - self.waiting_since > MEMORY_WAIT_SECONDS

    def start(self, key, gigabytes):
        self.running[key] = (gigabytes, time.monotonic())
        self.waiting_since = None

    def end(self, key):
        del self.running[key]


def compiler_version():
    try:
        return subprocess.run(["g++", "--version"], capture_output=True, text=True).stdout
    except OSError:
        return ""


def build_inputs(bench, obj):
    """Files a build reads: Verilator's dependency list, the bench folder and sw/."""
    depends = obj / f"V{bench.top}__ver.d"
    if not depends.is_file():
        return None
    words = depends.read_text().replace("\\\n", " ").split()
    inputs = {Path(word) if Path(word).is_absolute() else ROOT / word
              for word in words[words.index(":") + 1:]} if ":" in words else set()
    inputs = {path for path in inputs if obj not in path.parents}
    inputs |= {path for path in bench.folder.rglob("*")
               if path.is_file() and path.name != "tests.list"}
    inputs |= {path for path in (ROOT / "sw").rglob("*") if path.is_file()}
    return sorted(inputs)


def build_digest(commands, inputs):
    """Hash of the build commands (without job counts), the compiler and every input file."""
    command = [word for part in commands for word in part]
    words = [word for index, word in enumerate(command)
             if word != "-j" and (index == 0 or command[index - 1] != "-j")]
    digest = hashlib.sha256("\n".join(words + [compiler_version()]).encode())
    for path in inputs:
        if not path.is_file():
            return ""
        digest.update(f"\n{shown(path)}\n".encode())
        digest.update(hashlib.sha256(path.read_bytes()).digest())
    return digest.hexdigest()


# Each command runs in a process group of its own, so a timeout ends the compiles or
# the simulation below it too. An interrupt of the runner ends every group still running.
RUNNING = set()


def stop_running(signum, frame):
    for group in list(RUNNING):
        try:
            os.killpg(group, signal.SIGKILL)
        except OSError:
            pass
    sys.stdout.flush()
    os._exit(128 + signum)


def run_command(command, folder, output, timeout):
    """Status (None after the timeout), CPU seconds and largest process in GB of a command."""
    process = subprocess.Popen(command, cwd=folder, stdout=output, stderr=subprocess.STDOUT,
                               stdin=subprocess.DEVNULL, start_new_session=True)
    RUNNING.add(process.pid)
    try:
        return wait_for(process, timeout)
    finally:
        RUNNING.discard(process.pid)


def wait_for(process, timeout):
    deadline = time.monotonic() + timeout
    delay = 0.05
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            return process.returncode, usage.ru_utime + usage.ru_stime, usage.ru_maxrss / 2**20
        if time.monotonic() > deadline:
            os.killpg(process.pid, signal.SIGKILL)
            _, status, usage = os.wait4(process.pid, 0)
            process.returncode = os.waitstatus_to_exitcode(status)
            return None, usage.ru_utime + usage.ru_stime, usage.ru_maxrss / 2**20
        time.sleep(delay)
        delay = min(delay * 2, 0.5)


# A build is kept when its stamp, written after it succeeded, matches the command and inputs
# of this run. A bench built again loses the coverage data of its earlier build.
def build_bench(bench, build, jobs, opt):
    out = build / bench.name
    obj = out / "obj"
    stamp = out / "stamp"
    binary = obj / f"V{bench.top}"
    commands = build_commands(shown(bench.folder / "files.f"), bench.top, str(obj), jobs, opt,
                              bench.coverage)
    inputs = build_inputs(bench, obj)
    if inputs and stamp.is_file() and binary.is_file():
        digest = build_digest(commands, inputs)
        if digest and stamp.read_text().strip() == digest:
            bench.digest = digest
            print(f"kept the build of {bench.name}, same command and inputs", flush=True)
            return ""

    stamp.unlink(missing_ok=True)
    if (out / "data").is_dir():
        shutil.rmtree(out / "data")
    out.mkdir(parents=True, exist_ok=True)
    log = out / "build.log"
    started = time.time()
    start = time.monotonic()
    status = 0
    processor = peak = 0.0
    with log.open("w") as handle:
        for command in commands:
            handle.write(" ".join(command) + "\n")
            handle.flush()
            left = BUILD_TIMEOUT - (time.monotonic() - start)
            status, used, largest = run_command(command, ROOT, handle, max(left, 1))
            processor += used
            peak = max(peak, largest)
            if status is None:
                return f"build ran past {BUILD_TIMEOUT} s, see {shown(log)}"
            if status != 0:
                break
    if status != 0 or not binary.is_file():
        return f"bench did not build (status {status}), see {shown(log)}"
    bench.seconds = time.monotonic() - start
    print(f"built {bench.name} in {bench.seconds:.0f} s, {processor:.0f} s of CPU time, "
          f"largest process {peak:.1f} GB", flush=True)

    # A file edited during the build leaves it without a stamp, so the next run builds again
    inputs = build_inputs(bench, obj) or []
    if inputs and all(path.is_file() and path.stat().st_mtime < started for path in inputs):
        bench.digest = build_digest(commands, inputs)
        if bench.digest:
            stamp.write_text(bench.digest + "\n")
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


def data_file(build, test):
    return build / test.bench / "data" / f"{test.name}.{test.seed}.dat"


def run_key(bench, test):
    return " ".join([bench.key, test.name, str(test.seed), *test.plusargs, *["xfail"] * test.xfail])


def run_test(test, bench, build, timeout):
    command = [
        str(build / bench.name / "obj" / f"V{bench.top}"), f"+test={test.name}", f"+seed={test.seed}",
        f"+verilator+seed+{test.seed}", "+verilator+rand+reset+2", *test.plusargs,
    ]
    data = data_file(build, test)
    record = data.with_suffix(".run")
    if bench.coverage:
        data.parent.mkdir(exist_ok=True)
        data.unlink(missing_ok=True)
        record.unlink(missing_ok=True)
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
    if bench.coverage and bench.key:
        record.write_text(f"{run_key(bench, test)}\n{test.result} {test.seconds:.1f} {test.reason}\n")


def kept_run(test, bench, build):
    """Takes the result of an earlier run with the same build, test and inputs, if it left data."""
    data = data_file(build, test)
    record = data.with_suffix(".run")
    if not (bench.key and data.is_file() and record.is_file()):
        return False
    lines = record.read_text().splitlines()
    if len(lines) != 2 or lines[0] != run_key(bench, test):
        return False
    result, seconds, *reason = lines[1].split(" ", 2)
    test.result, test.seconds, test.reason = result, float(seconds), "".join(reason)
    test.kept = True
    return True


def test_inputs_digest():
    """Hash of the files that tests read at run time."""
    digest = hashlib.sha256()
    for path in sorted(TEST_INPUTS.rglob("*")) if TEST_INPUTS.is_dir() else []:
        if path.is_file():
            digest.update(f"{shown(path)}\n".encode())
            digest.update(hashlib.sha256(path.read_bytes()).digest())
    return digest.hexdigest()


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
        if test.seconds and not test.kept:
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
                        help="build with line and cover-point coverage, data in <bench>/data")
    parser.add_argument("--coverage-exclude", help="benches built without coverage, comma separated")
    parser.add_argument("--reuse", action="store_true",
                        help="take a test's result and data from an earlier run of the same build")
    parser.add_argument("--data-list", help="write the coverage data files of the selected tests here")
    parser.add_argument("--save-times", action="store_true",
                        help=f"write the build and test times of this run into {shown(TIMES)}")
    args = parser.parse_args()
    began = time.monotonic()
    signal.signal(signal.SIGINT, stop_running)
    signal.signal(signal.SIGTERM, stop_running)

    build = (ROOT / args.build).resolve()
    (build / "test").mkdir(parents=True, exist_ok=True)
    if not args.reuse:
        for old in (build / "test").glob("*.log"):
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
    plain = select(benches, args.coverage_exclude or "", lambda bench: bench.name)
    for bench in benches:
        bench.coverage = args.coverage and bench.name not in {other.name for other in plain}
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
    inputs = test_inputs_digest()
    lock = threading.Condition()
    order = itertools.count()
    ready = []
    threads = []
    free = args.jobs
    guard = MemoryGuard()

    def test_seconds(test):
        return test_times.get((test.bench, test.name, test.seed), DEFAULT_TEST_SECONDS)

    # Work starts by the longest chain that it begins: a test by its own seconds, a build by
    # its own plus those of its bench's longest test
    for bench in runnable:
        chain = build_times.get(bench.name, DEFAULT_BUILD_SECONDS) + max(map(test_seconds, bench.tests))
        ready.append((-chain, next(order), bench, None))

    def build_and_queue(bench, jobs):
        nonlocal free
        try:
            problem = build_bench(bench, build, jobs, args.opt)
        except Exception as error:
            problem = f"build crashed: {error}"
        bench.key = f"{bench.digest}-{inputs}" if bench.digest else ""
        with lock:
            free += jobs
            guard.end(bench.name)
            if problem:
                for test in bench.tests:
                    test.result, test.reason = "FAIL", problem
            else:
                for test in bench.tests:
                    if not (args.reuse and kept_run(test, bench, build)):
                        ready.append((-test_seconds(test), next(order), bench, test))
            lock.notify_all()
        if problem:
            print(f"error: {bench.name}: {problem}", file=sys.stderr, flush=True)

    def run_and_report(bench, test):
        nonlocal free
        try:
            run_test(test, bench, build, args.timeout)
        except Exception as error:
            test.result, test.reason = "FAIL", f"runner crashed: {error}"
        with lock:
            free += 1
            lock.notify_all()
        print(f"{test.result:5}  {test.bench}/{test.name} seed {test.seed}  "
              f"{test.seconds:.1f} s  {test.reason}".rstrip(), flush=True)

    # A build takes half the cores for a top-level bench and one for a unit bench, or all of
    # them when it is the only one, and a test takes one core. A build runs fewer jobs or
    # waits when its peak compile memory does not fit.
    def start_next():
        nonlocal free
        ready.sort(key=lambda item: item[:2])
        for index, (_, _, bench, test) in enumerate(ready):
            if test:
                ready.pop(index)
                free -= 1
                return threading.Thread(target=run_and_report, args=(bench, test))
            wanted = args.jobs if len(runnable) == 1 else 1 if bench.unit else max(1, args.jobs // 2)
            jobs = min(wanted, free)
            while jobs > 1 and not guard.fits(build_gigabytes(bench.name, jobs)):
                jobs -= 1
            if not guard.fits(build_gigabytes(bench.name, jobs)):
                continue
            ready.pop(index)
            free -= jobs
            guard.start(bench.name, build_gigabytes(bench.name, jobs))
            return threading.Thread(target=build_and_queue, args=(bench, jobs))
        return None

    with lock:
        while True:
            thread = start_next() if free > 0 else None
            if thread:
                thread.start()
                threads.append(thread)
            elif not ready and free == args.jobs:
                break
            else:
                # Free memory is polled, since nothing of ours signals it
                lock.wait(timeout=5)
    for thread in threads:
        thread.join()
    for test in tests:
        if not test.result:
            test.result, test.reason = "FAIL", "not run"

    # A test marked xfail that failed without writing data is left out. Any other test
    # without data fails the coverage run.
    if args.data_list:
        data = []
        for test in (test for bench in benches if bench.coverage for test in bench.tests):
            if test.result == "XFAIL" and not data_file(build, test).is_file():
                print(f"note: {test.bench}/{test.name} seed {test.seed} is marked xfail, failed "
                      f"and left no coverage data", flush=True)
            else:
                data.append(data_file(build, test))
        Path(args.data_list).write_text("".join(f"{path}\n" for path in data))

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
    kept = sum(test.kept for test in tests)
    print()
    if kept:
        print(f"{kept} results and their coverage data kept from an earlier run of the same builds")
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"{time.monotonic() - began:.0f} s, {usage.ru_utime + usage.ru_stime:.0f} s of CPU time")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not passed + len(known) else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# Regression runner

import argparse
import fnmatch
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor, wait
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
BUILD = Path(os.environ.get("DMP_BUILD", "build"))
LOGS = BUILD / "logs"
COVERAGE = BUILD / "coverage" / "tests"

VERILATOR = [
    "verilator", "--binary", "--timing", "--assert", "-Wno-fatal",
    "--x-assign", "unique", "--x-initial", "unique", "-j", "2",
]
COVERAGE_OPTIONS = ["--coverage-line", "--coverage-user"]
FAIL_MARKERS = ("TEST FAILED", "%Error", "Assertion failed")
DEFAULT_TIMEOUT = 600
BUILD_TIMEOUT = 3600
NAME = re.compile(r"^[A-Za-z0-9_.-]+$")

print_lock = threading.Lock()
running = set()


def say(text=""):
    with print_lock:
        print(text, flush=True)


class Test:
    def __init__(self, bench, name, seed, timeout, plusargs, origin):
        self.bench = bench
        self.name = name
        self.seed = seed
        self.timeout = timeout
        self.plusargs = plusargs
        self.origin = origin
        self.label = f"{bench}.{name}"
        self.display = f"{bench}/{name}"
        self.known = False
        self.status = None
        self.reason = ""
        self.seconds = 0.0
        self.measures = []


def parse_lists(errors):
    tests = []
    lists = sorted(Path("dv/tests").glob("regression_*.txt"))
    if not lists:
        errors.append("no test list dv/tests/regression_*.txt")
    for path in lists:
        for number, raw in enumerate(path.read_text().splitlines(), 1):
            origin = f"{path}:{number}"
            text = raw.split("#", 1)[0].strip()
            if not text:
                continue
            try:
                words = shlex.split(text)
            except ValueError as error:
                errors.append(f"{origin}: {error}")
                continue
            if len(words) < 2 or not NAME.match(words[0]) or not NAME.match(words[1]):
                errors.append(f"{origin}: expected '<bench> <test> [key=value ...] [+plusargs ...]'")
                continue
            seed, timeout, plusargs, bad = 1, DEFAULT_TIMEOUT, [], False
            for word in words[2:]:
                key, _, value = word.partition("=")
                if word.startswith("+"):
                    plusargs.append(word)
                elif key == "seed" and value.isdigit():
                    seed = int(value)
                elif key == "timeout" and value.isdigit() and int(value) > 0:
                    timeout = int(value)
                else:
                    errors.append(f"{origin}: cannot parse '{word}'")
                    bad = True
            if not bad:
                tests.append(Test(words[0], words[1], seed, timeout, plusargs, origin))

    # Tell repeated tests apart by their seed
    seen = {}
    for test in tests:
        seen.setdefault((test.bench, test.name), []).append(test)
    for group in seen.values():
        if len(group) == 1:
            continue
        seeds = [test.seed for test in group]
        for test in group:
            if seeds.count(test.seed) > 1:
                errors.append(f"{test.origin}: {test.display} seed={test.seed} is listed twice")
            test.label += f".seed{test.seed}"
            test.display += f" seed={test.seed}"
    return tests


def known_issues():
    path = Path("doc/known_issues.rst")
    if not path.exists():
        return set()
    entry = re.compile(r"^\s*[-*]\s+``([^`/]+/[^`]+)``\s*:")
    return {match.group(1) for match in map(entry.match, path.read_text().splitlines()) if match}


def bench_top(bench):
    text = Path(f"dv/benches/{bench}.f").read_text()
    text = re.sub(r"//[^\n]*|#[^\n]*", "", text)
    words = text.split()
    for index, word in enumerate(words):
        if word.startswith("--top-module=") or word.startswith("--top="):
            return word.split("=", 1)[1]
        if word in ("--top-module", "-top-module", "--top") and index + 1 < len(words):
            return words[index + 1]
    return None


def stop_all():
    for process in list(running):
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass


def run_logged(command, log_path, timeout):
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        running.add(process)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None
        finally:
            running.discard(process)


def build_bench(bench, coverage):
    started = time.time()
    log_path = LOGS / f"bench_{bench}.build.log"
    bench_file = Path(f"dv/benches/{bench}.f")
    if not bench_file.exists():
        return None, f"{bench_file} does not exist"
    top = bench_top(bench)
    if not top:
        return None, f"no --top-module in {bench_file}"
    mdir = BUILD / (f"bench_{bench}_cov" if coverage else f"bench_{bench}")
    command = VERILATOR + (COVERAGE_OPTIONS if coverage else [])
    command += ["-Mdir", str(mdir), "-f", str(bench_file)]
    status = run_logged(command, log_path, BUILD_TIMEOUT)
    executable = mdir / f"V{top}"
    if status is None:
        return None, f"build timed out after {BUILD_TIMEOUT} s, see {log_path}"
    if status != 0 or not executable.exists():
        lines = log_path.read_text(errors="replace").splitlines()
        errors = [line for line in lines if line.startswith("%Error")] or lines[-10:]
        detail = "\n".join("    " + line for line in errors[:10])
        return None, f"build failed (exit {status}), see {log_path}\n{detail}"
    return executable, f"built in {time.time() - started:.0f} s"


def run_test(test, executable, coverage):
    started = time.time()
    log_path = LOGS / f"{test.label}.log"
    command = [str(executable), f"+TEST={test.name}", f"+verilator+seed+{test.seed}",
               "+verilator+rand+reset+2"] + test.plusargs
    if coverage:
        command.append(f"+verilator+coverage+file+{COVERAGE / (test.label + '.dat')}")
    status = run_logged(command, log_path, test.timeout)
    test.seconds = time.time() - started

    # Judge the output
    passed_line, failed_line = False, None
    with open(log_path, errors="replace") as log:
        for line in log:
            line = line.rstrip("\n")
            if line.lstrip().startswith("MEASURE "):
                test.measures.append(line.strip())
            if "TEST PASSED" in line:
                passed_line = True
            if failed_line is None and any(marker in line for marker in FAIL_MARKERS):
                failed_line = line.strip()
    if status is None:
        test.status, test.reason = "TIMEOUT", f"no exit after {test.timeout} s"
    elif failed_line:
        test.status, test.reason = "FAIL", failed_line
    elif status != 0:
        test.status, test.reason = "FAIL", f"exit status {status}"
    elif not passed_line:
        test.status, test.reason = "FAIL", "no TEST PASSED line"
    else:
        test.status = "PASS"
    if test.known:
        test.status = "UNEXPECTED PASS" if test.status == "PASS" else "KNOWN FAIL"


def report(test, progress):
    with print_lock:
        print(f"[{progress}] {test.status:<15} {test.display} ({test.seconds:.1f} s)", flush=True)
        if test.status != "PASS":
            if test.reason:
                print(f"      {test.reason[:300]}")
            if test.status != "BUILD FAILED":
                print(f"      log: {LOGS / (test.label + '.log')}")
        for line in test.measures:
            print(f"      {line}")
        sys.stdout.flush()


def main():
    parser = argparse.ArgumentParser(description="Build the benches and run the regression.")
    parser.add_argument("--bench", action="append", help="run only this bench (glob, repeatable)")
    parser.add_argument("--test", action="append", help="run only this test (glob, repeatable)")
    parser.add_argument("--list", action="store_true", help="list the tests and stop")
    parser.add_argument("--coverage", action="store_true", help="build with coverage and save it")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("DMP_JOBS", os.cpu_count() or 1)),
                        help="processor cores to use (default: all, or DMP_JOBS)")
    args = parser.parse_args()
    os.chdir(ROOT)

    # Share compiled objects between builds when ccache is there
    if "OBJCACHE" not in os.environ and shutil.which("ccache"):
        os.environ["OBJCACHE"] = "ccache"
        os.environ.setdefault("CCACHE_DIR", str(ROOT / BUILD / "ccache"))
        os.environ.setdefault("CCACHE_BASEDIR", str(ROOT))

    errors = []
    tests = parse_lists(errors)
    known = known_issues()
    for test in tests:
        test.known = f"{test.bench}/{test.name}" in known
    if args.bench:
        tests = [t for t in tests if any(fnmatch.fnmatchcase(t.bench, b) for b in args.bench)]
    if args.test:
        tests = [t for t in tests if any(fnmatch.fnmatchcase(t.name, n) for n in args.test)]
    for error in errors:
        print(f"ERROR {error}")

    # List only
    if args.list:
        for test in tests:
            extras = [f"seed={test.seed}", f"timeout={test.timeout}"] + test.plusargs
            note = "  (known issue)" if test.known else ""
            print(f"{test.display:<40} {' '.join(extras)}{note}")
        print(f"{len(tests)} tests in {len({t.bench for t in tests})} benches")
        return 1 if errors else 0

    if not tests:
        print("no test selected, which counts as a failure")
        print(f"0 passed, {len(errors) or 1} failed")
        return 1

    LOGS.mkdir(parents=True, exist_ok=True)
    if args.coverage:
        COVERAGE.mkdir(parents=True, exist_ok=True)
    benches = sorted({test.bench for test in tests})
    jobs = max(1, args.jobs)
    build_workers = max(1, min(4, jobs // 2))
    print(f"building {len(benches)} benches ({build_workers} at a time), "
          f"running {len(tests)} tests ({jobs} at a time)", flush=True)

    builders = ThreadPoolExecutor(build_workers)
    runners = ThreadPoolExecutor(jobs)
    done = [0]
    test_futures = []
    futures_lock = threading.Lock()
    bench_failed = []

    def finish(test):
        with print_lock:
            done[0] += 1
            progress = f"{done[0]:>3}/{len(tests)}"
        report(test, progress)

    def test_job(test, executable):
        run_test(test, executable, args.coverage)
        finish(test)

    def build_job(bench):
        executable, message = build_bench(bench, args.coverage)
        say(f"bench {bench}: {message}")
        members = [test for test in tests if test.bench == bench]
        if executable is None:
            bench_failed.append(bench)
            for test in members:
                test.status, test.reason = "BUILD FAILED", f"bench {bench} did not build"
                finish(test)
            return
        with futures_lock:
            test_futures.extend(runners.submit(test_job, test, executable) for test in members)

    try:
        wait([builders.submit(build_job, bench) for bench in benches])
        builders.shutdown()
        with futures_lock:
            pending = list(test_futures)
        wait(pending)
        runners.shutdown()
    except KeyboardInterrupt:
        stop_all()
        raise

    # Save measurements
    measures = [line for test in tests for line in test.measures]
    (BUILD / "measurements.txt").write_text("".join(line + "\n" for line in measures))
    with open(LOGS / "results.tsv", "w") as results:
        for test in tests:
            results.write(f"{test.status}\t{test.display}\t{test.seconds:.1f}\t{test.reason}\n")

    # Summarize
    passed = sum(test.status in ("PASS", "UNEXPECTED PASS") for test in tests)
    failed = sum(test.status in ("FAIL", "TIMEOUT", "BUILD FAILED") for test in tests)
    failed += len(errors)
    known_failed = sum(test.status == "KNOWN FAIL" for test in tests)
    unexpected = sum(test.status == "UNEXPECTED PASS" for test in tests)
    if measures:
        print(f"{len(measures)} measurements saved in {BUILD / 'measurements.txt'}")
    if known_failed or unexpected:
        print(f"{known_failed} known failures, {unexpected} unexpected passes (see doc/known_issues.rst)")
    if bench_failed:
        print(f"benches that did not build: {' '.join(sorted(bench_failed))}")
    if errors:
        print(f"{len(errors)} test list errors counted as failures")
    print(f"{passed} passed, {failed} failed", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# Cayuga-ACL test runner

import argparse
import fnmatch
import os
import re
import shutil
import signal
import subprocess
import sys
import time
import zlib
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TEST_LIST = ROOT / "dv" / "tests" / "list.txt"
TB_DIR = ROOT / "dv" / "tb"
MACRO_DIR = ROOT / "dv" / "macros"
BUILD_DIR = ROOT / "build" / "test"
LOG_DIR = BUILD_DIR / "logs"

RTL_LISTS = {
    "default": ROOT / "rtl" / "cay_acl.f",
    "min": ROOT / "rtl" / "cay_acl_min.f",
    "macros": ROOT / "rtl" / "cay_acl.f",
}

DEFAULT_TIMEOUT = 300
BUILD_TIMEOUT = 3600
FAIL_PATTERNS = ("%Error", "%Fatal", "Assertion failed", "TEST FAILED")

VERILATOR_FLAGS = [
    "--binary",
    "--assert",
    "--timing",
    "-Wno-fatal",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "--timescale", "1ns/1ps",
    # gcc -O2 takes up to half an hour on the testbench classes, and -O1 runs
    # the tests about as fast
    "-CFLAGS", "-O1",
]


class Test:
    def __init__(self, name, top, build, plusargs, seed, timeout, known_fail, line):
        self.name = name
        self.top = top
        self.build = build
        self.plusargs = plusargs
        self.seed = seed
        self.timeout = timeout
        self.known_fail = known_fail
        self.line = line


def say(text):
    print(text, flush=True)


def parse_list(path):
    tests = []
    errors = []
    names = set()
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        where = f"{path}:{number}"
        if len(fields) < 3:
            errors.append(f"{where}: expected name, top and build")
            continue
        name, top, build = fields[:3]
        if build not in RTL_LISTS:
            errors.append(f"{where}: unknown build '{build}'")
            continue
        if name in names:
            errors.append(f"{where}: test '{name}' listed twice")
            continue
        names.add(name)

        plusargs = []
        seed = zlib.crc32(name.encode()) & 0x7FFFFFFF
        timeout = DEFAULT_TIMEOUT
        known_fail = False
        for field in fields[3:]:
            if field.startswith("+"):
                plusargs.append(field)
            elif field.startswith("seed="):
                seed = int(field[5:])
            elif field.startswith("timeout="):
                timeout = int(field[8:])
            elif field == "known-fail":
                known_fail = True
            else:
                errors.append(f"{where}: unknown field '{field}'")
        tests.append(Test(name, top, build, plusargs, seed, timeout, known_fail, number))
    return tests, errors


def select(tests, patterns):
    if not patterns:
        return tests
    chosen = []
    for test in tests:
        for pattern in patterns:
            if any(c in pattern for c in "*?["):
                hit = fnmatch.fnmatchcase(test.name, pattern)
            else:
                hit = pattern in test.name
            if hit:
                chosen.append(test)
                break
    return chosen


def build_dir(build, top):
    return BUILD_DIR / build / top


def run_logged(command, log_path, timeout, cwd=ROOT):
    # Run in a new process group so that a time-out can stop every child
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(str(c) for c in command) + "\n\n")
        log.flush()
        process = subprocess.Popen(
            [str(c) for c in command],
            cwd=cwd,
            stdout=log,
            stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL,
            start_new_session=True,
        )
        try:
            return process.wait(timeout=timeout), False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            log.write(f"\nstopped after {timeout} s\n")
            return None, True


def build(build_name, top, jobs):
    out = build_dir(build_name, top)
    out.mkdir(parents=True, exist_ok=True)
    log_path = out / "build.log"
    tb_list = TB_DIR / f"{top}.f"
    rtl_list = RTL_LISTS[build_name]
    for needed in (rtl_list, tb_list):
        if not needed.is_file():
            log_path.write_text(f"missing file list {needed}\n")
            return False, log_path, 0.0

    command = ["verilator", *VERILATOR_FLAGS, "--build-jobs", str(jobs),
               "--top-module", top, "-Mdir", out, "-o", f"V{top}", "-F", rtl_list]
    if build_name == "macros":
        command += ["+define+CAY_USE_MACROS", *sorted(MACRO_DIR.glob("*.sv"))]
    command += ["-F", tb_list]

    start = time.monotonic()
    code, timed_out = run_logged(command, log_path, BUILD_TIMEOUT)
    ok = (code == 0) and not timed_out and (out / f"V{top}").is_file()
    return ok, log_path, time.monotonic() - start


def judge(code, timed_out, log_path):
    if timed_out:
        return "time-out"
    text = log_path.read_text(errors="replace")
    for pattern in FAIL_PATTERNS:
        if pattern in text:
            return f"log contains '{pattern}'"
    if code != 0:
        return f"exit code {code}"
    if not re.search(r"^.*TEST PASSED", text, re.MULTILINE):
        return "no TEST PASSED line"
    return None


def run_test(test, timeout_override):
    binary = build_dir(test.build, test.top) / f"V{test.top}"
    log_path = LOG_DIR / f"{test.name}.log"
    command = [binary, f"+verilator+seed+{test.seed}", "+verilator+rand+reset+2", *test.plusargs]
    timeout = timeout_override or test.timeout
    start = time.monotonic()
    code, timed_out = run_logged(command, log_path, timeout)
    return judge(code, timed_out, log_path), log_path, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser(description="Build and run the simulation tests.")
    parser.add_argument("patterns", nargs="*",
                        help="run only tests whose name contains one of these (globs allowed)")
    parser.add_argument("--list", action="store_true", help="print the selected tests and stop")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1,
                        help="parallel jobs (default: all cores)")
    parser.add_argument("--seed", type=int, help="seed for every selected test")
    parser.add_argument("--timeout", type=int, help="wall-clock limit per test in seconds")
    parser.add_argument("--test-list", type=Path, default=TEST_LIST,
                        help="test list (default: dv/tests/list.txt)")
    parser.add_argument("--rtl-list", type=Path,
                        help="RTL file list for the default and macros builds")
    args = parser.parse_args()

    if args.rtl_list:
        RTL_LISTS["default"] = RTL_LISTS["macros"] = args.rtl_list.resolve()
    tests, errors = parse_list(args.test_list.resolve())
    for error in errors:
        say(f"error: {error}")
    tests = select(tests, args.patterns)
    if args.seed is not None:
        for test in tests:
            test.seed = args.seed

    if args.list:
        for test in tests:
            flags = " ".join(test.plusargs + (["known-fail"] if test.known_fail else []))
            say(f"{test.name:32} {test.top:28} {test.build:8} seed={test.seed} {flags}".rstrip())
        return 1 if errors else 0

    if shutil.which("verilator") is None:
        say("error: verilator not found")
        errors.append("verilator not found")
    if not tests:
        say("error: no test selected")
        say("0 passed, 0 failed")
        return 1
    jobs = max(1, args.jobs)
    LOG_DIR.mkdir(parents=True, exist_ok=True)

    # Build each testbench once per build
    pairs = sorted({(test.build, test.top) for test in tests})
    parallel = min(len(pairs), jobs)
    build_jobs = max(1, jobs // parallel)
    say(f"building {len(pairs)} testbench(es), {parallel} at a time")
    built = {}
    with ThreadPoolExecutor(max_workers=parallel) as pool:
        futures = {pair: pool.submit(build, pair[0], pair[1], build_jobs) for pair in pairs}
        for pair in pairs:
            ok, log_path, seconds = futures[pair].result()
            built[pair] = (ok, log_path)
            state = "built" if ok else "BUILD FAILED"
            say(f"  {state} {pair[0]}/{pair[1]} in {seconds:.0f} s"
                + ("" if ok else f", log {log_path.relative_to(ROOT)}"))

    # Run the tests
    say(f"running {len(tests)} test(s) on {jobs} job(s)")
    results = {}
    runnable = [t for t in tests if built[(t.build, t.top)][0]]
    for test in tests:
        if not built[(test.build, test.top)][0]:
            results[test.name] = ("build failed", built[(test.build, test.top)][1], 0.0)
    done = 0
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(run_test, test, args.timeout): test for test in runnable}
        for future in as_completed(futures):
            test = futures[future]
            reason, log_path, seconds = future.result()
            results[test.name] = (reason, log_path, seconds)
            done += 1
            if reason is None:
                note = " (listed as known-fail)" if test.known_fail else ""
                say(f"  [{done}/{len(runnable)}] PASS {test.name} in {seconds:.1f} s{note}")
            else:
                label = "KNOWN-FAIL" if test.known_fail else "FAIL"
                say(f"  [{done}/{len(runnable)}] {label} {test.name}: {reason}, "
                    f"log {log_path.relative_to(ROOT)}")

    # Summarize
    passed = [t for t in tests if results[t.name][0] is None]
    failed = [t for t in tests if results[t.name][0] is not None]
    unexpected = [t for t in failed if not t.known_fail]
    known = [t for t in failed if t.known_fail]
    if unexpected:
        say("failed:")
        for test in unexpected:
            reason, log_path, _ = results[test.name]
            say(f"  {test.name} ({reason}) log {log_path.relative_to(ROOT)}")
    if known:
        say("known failures:")
        for test in known:
            reason, log_path, _ = results[test.name]
            say(f"  {test.name} ({reason}) log {log_path.relative_to(ROOT)}")
    say(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if (unexpected or errors) else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# Cayuga-ACL test runner

import argparse
import fcntl
import fnmatch
import functools
import hashlib
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
import zlib
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TEST_LIST = ROOT / "dv" / "tests" / "list.txt"
TB_DIR = ROOT / "dv" / "tb"
MACRO_DIR = ROOT / "dv" / "macros"
BUILD_DIR = ROOT / "build" / "test"
LOG_DIR = BUILD_DIR / "logs"
COVERAGE_DIR = BUILD_DIR / "coverage"
RESULTS = BUILD_DIR / "results.json"
DURATIONS = BUILD_DIR / "durations.json"
STAMP = "build.stamp"

RTL_LISTS = {
    "default": ROOT / "rtl" / "cay_acl.f",
    "min": ROOT / "rtl" / "cay_acl_min.f",
    "small": ROOT / "rtl" / "cay_acl_small.f",
    "macros": ROOT / "rtl" / "cay_acl.f",
    "route": ROOT / "rtl" / "cay_route.f",
    "route_macros": ROOT / "rtl" / "cay_route.f",
}
MACRO_BUILDS = {"macros", "route_macros"}

# The top-level testbench is built once per build with line and cover point
# counters, so that its tests also give the coverage figures. The wrappers
# testbench adds the directed FIFO cases that the top cannot reach.
COVERAGE_TOPS = {"cay_acl_tb", "cay_wrappers_tb", "cay_route_tb", "cay_route_formal_sim_tb"}
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]

# Testbenches whose C++ takes minutes, started first and given more cores,
# and the time expected for any other build
HEAVY_TOPS = {"cay_acl_tb", "cay_route_tb", "cay_route_level_tb"}
UNIT_BUILD_TIME = 120

# Leave out Verilator's gate optimization for the top-level testbench. Its
# preload writes flops and SRAM words of the design from the testbench, and
# any such writer, even of a single flop, makes the gate step take most of
# Verilator's time (290 s of 420 s for the default build). The model built
# without it passed the same tests in the same time.
NO_GATE_TOPS = {"cay_acl_tb"}

# A hang is the testbench's own cycle watchdog to find. The wall-clock limit
# only stops a stuck process, so it sits far above the longest two-core run:
# WALL_FACTOR times the test's timeout= field, and never below WALL_FLOOR.
DEFAULT_TIMEOUT = 300
WALL_FACTOR = 4
WALL_FLOOR = 1200
BUILD_TIMEOUT = 3600
FAIL_PATTERNS = ("%Error", "%Fatal", "Assertion failed", "TEST FAILED")

VERILATOR_FLAGS = [
    "--cc",
    "--exe",
    "--main",
    "--assert",
    "--timing",
    "-Wno-fatal",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "--timescale", "1ns/1ps",
]

# Compile the model at -O1, because -O2 takes far longer on the testbench
# classes and runs the tests about as fast. Code that runs once (the __Slow
# files) stays at -O0, and so do two kinds of long function in the fast files:
# a coroutine of more than LONG_FUNCTION lines, in practice a test sequence
# that Verilator inlines into the coroutines of an initial block and that
# spends its time waiting for clocks, and a function of more than
# ONCE_FUNCTION lines in which at least ONCE_SHARE of the lines name the
# preload, which runs once per test. An optimize attribute on the top-level
# test coroutine made gcc take longer than -O1, so these functions are moved
# into a __Slow file of their own and the rest of their file stays at -O1.
DEFAULT_OPT = 1
LONG_FUNCTION = 5000

# The small build serves one test of a few seconds, so all of its C++ is
# compiled at -O0, which saves about a quarter of its compile time
BUILD_OPT = {"small": 0}
ONCE_FUNCTION = 1000
ONCE_PATTERN = "preload"
ONCE_SHARE = 0.2

# Compile through ccache when it is installed. The cache sits in the build
# folder, because CI runs with an empty HOME, and a mutant copy of the tree is
# pointed at the cache of the tree it was copied from.
CACHE_DIR = ROOT / "build" / "ccache"
CACHE_SIZE = "2G"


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


def relative(path):
    try:
        return Path(path).resolve().relative_to(ROOT)
    except ValueError:
        return Path(path)


def run_logged(command, log_path, timeout, cwd=ROOT, append=False, env=None):
    # Run in a process group of its own, so that the wall-clock limit can stop
    # every child. A new session would also give the child a scheduler
    # autogroup of its own, in which the caller's nice value no longer counts.
    with open(log_path, "a" if append else "w") as log:
        log.write("$ " + " ".join(str(c) for c in command) + "\n\n")
        log.flush()
        process = subprocess.Popen(
            [str(c) for c in command],
            cwd=cwd,
            stdout=log,
            stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL,
            process_group=0,
            env=env,
        )
        try:
            return process.wait(timeout=timeout), False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            log.write(f"\nstopped by the wall-clock limit of {timeout} s\n")
            return None, True


def cache_env():
    if shutil.which("ccache") is None:
        return None
    env = dict(os.environ)
    env.setdefault("CCACHE_DIR", str(CACHE_DIR))
    env.setdefault("CCACHE_MAXSIZE", CACHE_SIZE)
    env.setdefault("CCACHE_NOHASHDIR", "1")
    return env


def build_command(build_name, top, coverage):
    # Give paths relative to the tree, so that a copy of the tree generates
    # the same C++
    out = relative(build_dir(build_name, top))
    command = ["verilator", *VERILATOR_FLAGS, "--top-module", top, "-Mdir", out, "-o", f"V{top}",
               "-F", relative(RTL_LISTS[build_name])]
    if coverage and top in COVERAGE_TOPS:
        command += COVERAGE_FLAGS
    if top in NO_GATE_TOPS:
        command.append("-fno-gate")
    if build_name in MACRO_BUILDS:
        command += ["+define+CAY_USE_MACROS", *[relative(p) for p in sorted(MACRO_DIR.glob("*.sv"))]]
    command += ["-F", relative(TB_DIR / f"{top}.f")]
    return command


# Name every object as a goal, largest source first, so that make starts the
# longest compiles first and the last ones to finish are short
def compile_command(out, top, jobs, opt, env):
    command = ["make", "-C", out, "-f", f"V{top}.mk", "-j", str(jobs), f"OPT_FAST=-O{opt}"]
    if env is not None:
        command.append("OBJCACHE=ccache")
    sources = [Path(out) / f"{name}.cpp" for name in model_files(Path(out) / f"V{top}_classes.mk")]
    sources.sort(key=lambda path: -path.stat().st_size)
    return command + [f"{path.stem}.o" for path in sources] + [f"V{top}"]


# List the generated files of the model that make compiles, from the class lists
def model_files(classes):
    names = []
    listing = False
    for text in classes.read_text().splitlines():
        if text.startswith(("VM_CLASSES_", "VM_SUPPORT_")):
            listing = text.endswith("\\")
            names += text.split("+=", 1)[1].replace("\\", "").split()
        elif listing:
            listing = text.endswith("\\")
            names += text.replace("\\", "").split()
    return [name for name in names if (classes.parent / f"{name}.cpp").is_file()]


@functools.lru_cache(maxsize=None)
def tool_versions():
    versions = []
    for command in (["verilator", "--version"], ["c++", "--version"]):
        try:
            text = subprocess.run(command, capture_output=True, text=True).stdout
        except OSError:
            text = ""
        versions.append((text.splitlines() or ["no " + command[0]])[0])
    return tuple(versions)


# Hash every input that Verilator read, as listed in its dependency file.
# None means that the build cannot be reused.
def build_stamp(out, top, settings, since=None):
    deps = out / f"V{top}__ver.d"
    if not deps.is_file():
        return None
    _, _, inputs = deps.read_text().replace("\\\n", " ").partition(":")
    lines = [" ".join(str(item) for item in setting) for setting in settings]
    lines += tool_versions()
    for name in sorted(set(inputs.split())):
        path = Path(name) if Path(name).is_absolute() else ROOT / name
        try:
            info = path.stat()
            if since is not None and info.st_mtime > since:
                return None
            if info.st_size > 4_000_000:
                digest = f"{info.st_size} {info.st_mtime_ns}"
            else:
                digest = hashlib.sha256(path.read_bytes()).hexdigest()
        except OSError:
            return None
        lines.append(f"{name} {digest}")
    return "\n".join(lines) + "\n"


LOCKED = "locked"


class Build:
    """One testbench, Verilator and then the C++ compile.

    A lock file beside the build folder is held from the start of Verilator
    to the end of the compile, so that two runners in one tree (make test and
    the mutant reference) never build the same testbench at once. The second
    one waits without holding a core and then reuses the build when its stamp
    still matches. The lock is not held while tests run, so each test checks
    that the binary is still the one that its runner built or reused.
    """

    def __init__(self, build_name, top, opt, coverage):
        self.name = build_name
        self.top = top
        self.opt = opt
        self.out = build_dir(build_name, top)
        self.log_path = self.out / "build.log"
        self.command = build_command(build_name, top, coverage)
        self.settings = [self.command, [f"OPT_FAST=-O{opt}", f"LONG_FUNCTION={LONG_FUNCTION}",
                                        f"ONCE={ONCE_PATTERN} {ONCE_FUNCTION} {ONCE_SHARE}"]]
        self.binary = self.out / f"V{top}"
        self.lock = None
        self.started = 0.0
        self.verilate_seconds = 0.0
        self.compile_seconds = 0.0
        self.reused = False
        self.timed_out = False
        self.identity = None

    def release(self):
        if self.lock is not None:
            self.lock.close()
            self.lock = None

    # Take the lock, or with wait=False report whether another runner holds it
    def take_lock(self, wait):
        self.out.mkdir(parents=True, exist_ok=True)
        lock = open(self.out.parent / f"{self.top}.lock", "w")
        try:
            fcntl.flock(lock, fcntl.LOCK_EX if wait else fcntl.LOCK_EX | fcntl.LOCK_NB)
        except BlockingIOError:
            lock.close()
            return False
        self.lock = lock
        return True

    # Reuse or verilate, holding the lock. True when the build can go on,
    # LOCKED when another runner is building it.
    def verilate(self):
        if self.lock is None and not self.take_lock(wait=False):
            return LOCKED
        stamp = self.out / STAMP
        if stamp.is_file() and self.binary.is_file() \
                and stamp.read_text() == build_stamp(self.out, self.top, self.settings):
            self.reused = True
            self.identity = binary_identity(self.binary)
            self.release()
            return True

        # Start from an empty folder, because make does not see a changed
        # setting, and ccache still serves every object that did not change
        shutil.rmtree(self.out)
        self.out.mkdir()
        for needed in (RTL_LISTS[self.name], TB_DIR / f"{self.top}.f"):
            if not needed.is_file():
                self.log_path.write_text(f"missing file list {needed}\n")
                self.release()
                return False

        self.started = time.time()
        start = time.monotonic()
        code, self.timed_out = run_logged(self.command, self.log_path, BUILD_TIMEOUT)
        if code == 0 and not self.timed_out:
            try:
                moved = " ".join(split_rarely_run(self.out, self.top)) or "nothing"
            except ValueError as error:
                moved = f"nothing, failed: {error}"
                code = 1
            with open(self.log_path, "a") as log:
                log.write(f"\nmoved to -O0: {moved}\n")
        self.verilate_seconds = time.monotonic() - start
        if code != 0 or self.timed_out:
            self.release()
            return False
        return True

    # Compile, and stamp the build unless an input changed since Verilator started
    def compile(self, jobs):
        env = cache_env()
        command = compile_command(relative(self.out), self.top, jobs, self.opt, env)
        left = max(1, BUILD_TIMEOUT - int(self.verilate_seconds))
        start = time.monotonic()
        code, self.timed_out = run_logged(command, self.log_path, left, append=True, env=env)
        self.compile_seconds = time.monotonic() - start
        ok = (code == 0) and not self.timed_out and self.binary.is_file()
        if ok:
            stamp = build_stamp(self.out, self.top, self.settings, since=self.started)
            if stamp is not None:
                (self.out / STAMP).write_text(stamp)
            self.identity = binary_identity(self.binary)
        self.release()
        return ok


# Move the long functions that run rarely (see LONG_FUNCTION) out of each
# fast file into a __Slow file beside it, which make compiles at -O0 with the
# slow precompiled header. Every definition starts in the first column and
# ends with a closing brace there, and the new file takes the prologue and
# every declaration of the old one.
FUNCTION_START = re.compile(r"^\S.*\) \{$")


def split_rarely_run(out, top):
    moved = []
    for path in sorted(out.glob(f"V{top}*.cpp")):
        if path.name.endswith("__Slow.cpp"):
            continue
        lines = path.read_text().splitlines(keepends=True)
        spans = []
        number = 0
        while number < len(lines):
            if FUNCTION_START.match(lines[number]):
                try:
                    end = lines.index("}\n", number) + 1
                except ValueError:
                    raise ValueError(f"{path.name}:{number + 1}: function without an end") from None
                spans.append((number, end))
                number = end
            else:
                number += 1
        chosen = [span for span in spans if rarely_run(lines[span[0]:span[1]])]
        if not chosen:
            continue

        # Keep the lines outside the chosen functions, and add those outside
        # every function to the new file
        inside = set()
        for first, end in spans:
            inside.update(range(first, end))
        taken = set()
        for first, end in chosen:
            taken.update(range(first, end))
        once = path.with_name(f"{path.stem}__Once__Slow.cpp")
        once.write_text("".join(text for number, text in enumerate(lines)
                                if number not in inside or number in taken))
        path.write_text("".join(text for number, text in enumerate(lines) if number not in taken))
        moved.append(once.stem)
    if moved:
        with open(out / f"V{top}_classes.mk", "a") as classes:
            classes.write("\n# Long functions that run rarely, moved by dv/run_tests.py\n")
            classes.writelines(f"VM_CLASSES_SLOW += {name}\n" for name in moved)
    return moved


def rarely_run(body):
    if body[0].startswith("VlCoroutine ") and len(body) > LONG_FUNCTION:
        return True
    return len(body) > ONCE_FUNCTION \
        and sum(ONCE_PATTERN in text for text in body) >= ONCE_SHARE * len(body)


def judge(code, timed_out, log_path, limit):
    if timed_out:
        return f"stopped by the wall-clock limit of {limit} s"
    text = log_path.read_text(errors="replace")
    for pattern in FAIL_PATTERNS:
        if pattern in text:
            return f"log contains '{pattern}'"
    if code != 0:
        return f"exit code {code}"
    if not re.search(r"^.*TEST PASSED", text, re.MULTILINE):
        return "no TEST PASSED line"
    return None


def coverage_file(test):
    return COVERAGE_DIR / f"{test.name}.dat"


def wall_limit(test, override):
    return override or max(WALL_FLOOR, WALL_FACTOR * test.timeout)


def binary_identity(binary):
    try:
        info = binary.stat()
    except OSError:
        return None
    return info.st_ino, info.st_size, info.st_mtime_ns


# Fail a test whose binary another runner rebuilt before or during the run,
# because its verdict would belong to that runner's settings and sources
def run_test(test, build, timeout_override, coverage):
    binary = build.binary
    log_path = LOG_DIR / f"{test.name}.log"
    replaced = f"{relative(binary)} was rebuilt by another runner"
    if binary_identity(binary) != build.identity:
        log_path.write_text(replaced + "\n")
        return replaced, log_path, 0.0
    command = [binary, f"+verilator+seed+{test.seed}", "+verilator+rand+reset+2", *test.plusargs]
    if coverage and test.top in COVERAGE_TOPS:
        data = coverage_file(test)
        data.unlink(missing_ok=True)
        command.append(f"+verilator+coverage+file+{data}")
    limit = wall_limit(test, timeout_override)
    start = time.monotonic()
    code, timed_out = run_logged(command, log_path, limit)
    seconds = time.monotonic() - start
    if binary_identity(binary) != build.identity:
        return replaced, log_path, seconds
    return judge(code, timed_out, log_path, limit), log_path, seconds


class Scheduler:
    """Run builds and tests on a fixed number of cores, longest first.

    A build holds one core while Verilator runs and then several while its
    C++ compiles, and a test holds one. A test becomes ready when its
    testbench is built. Among the ready tasks the
    longest expected one starts first, and a shorter one fills cores that the
    longest cannot use yet. A build that another runner is making waits on a
    thread of its own and holds no core until it can go on.
    """

    def __init__(self, cores):
        self.cores = cores
        self.free = cores
        self.ready = []
        self.running = 0
        self.parked = 0
        self.lock = threading.Condition()

    def add(self, cost, cores, work, done):
        with self.lock:
            self.ready.append((cost, min(cores, self.cores), work, done))
            self.lock.notify_all()

    # Wait on a thread of its own, holding no core, and then queue the task
    def park(self, wait, cost, cores, work, done):
        def waiting():
            try:
                wait()
            finally:
                with self.lock:
                    self.parked -= 1
                    self.ready.append((cost, min(cores, self.cores), work, done))
                    self.lock.notify_all()

        with self.lock:
            self.parked += 1
        threading.Thread(target=waiting, daemon=True).start()

    def _finish(self, cores, done, result):
        done(result)
        with self.lock:
            self.free += cores
            self.running -= 1
            self.lock.notify_all()

    def _start(self, entry):
        _, cores, work, done = entry
        self.free -= cores
        self.running += 1
        thread = threading.Thread(target=self._work, args=(cores, work, done), daemon=True)
        thread.start()

    def _work(self, cores, work, done):
        try:
            result = work()
        except OSError as error:
            result = (None, error)
        self._finish(cores, done, result)

    def run(self):
        with self.lock:
            while self.ready or self.running or self.parked:
                self.ready.sort(key=lambda entry: -entry[0])
                started = True
                while started:
                    started = False
                    for entry in self.ready:
                        if entry[1] <= self.free:
                            self.ready.remove(entry)
                            self._start(entry)
                            started = True
                            break
                self.lock.wait()


def load_durations():
    try:
        return json.loads(DURATIONS.read_text())
    except (OSError, ValueError):
        return {}


def main():
    parser = argparse.ArgumentParser(description="Build and run the simulation tests.")
    parser.add_argument("patterns", nargs="*",
                        help="run only tests whose name contains one of these (globs allowed)")
    parser.add_argument("--list", action="store_true", help="print the selected tests and stop")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1,
                        help="cores to use (default: all)")
    parser.add_argument("--seed", type=int, help="seed for every selected test")
    parser.add_argument("--timeout", type=int,
                        help=f"wall-clock limit per test in seconds (default: {WALL_FACTOR} "
                        f"times its timeout= field, at least {WALL_FLOOR})")
    parser.add_argument("--test-list", type=Path, default=TEST_LIST,
                        help="test list (default: dv/tests/list.txt)")
    parser.add_argument("--rtl-list", type=Path,
                        help="RTL file list for the default and macros builds")
    parser.add_argument("--opt", type=int, choices=range(4),
                        help=f"C++ optimization level (default: {DEFAULT_OPT}, or 0 for the "
                        f"{' and '.join(BUILD_OPT)} build)")
    parser.add_argument("--no-coverage", action="store_true",
                        help="build the top-level testbench without coverage counters")
    parser.add_argument("--work", type=Path,
                        help="folder for logs, coverage data and verdicts (default: build/test)")
    parser.add_argument("--builds-done", type=Path,
                        help="file to write once every build has finished")
    args = parser.parse_args()
    started = time.monotonic()
    coverage = not args.no_coverage
    if args.work:
        global LOG_DIR, COVERAGE_DIR, RESULTS, DURATIONS
        work = args.work.resolve()
        LOG_DIR = work / "logs"
        COVERAGE_DIR = work / "coverage"
        RESULTS = work / "results.json"
        DURATIONS = work / "durations.json"
    if args.builds_done:
        args.builds_done = args.builds_done.resolve()
        args.builds_done.unlink(missing_ok=True)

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
            say(f"{test.name:32} {test.top:28} {test.build:12} seed={test.seed} {flags}".rstrip())
        return 1 if errors else 0

    if shutil.which("verilator") is None:
        say("error: verilator not found")
        errors.append("verilator not found")
    if not tests:
        say("error: no test selected")
        say("0 passed, 0 failed")
        return 1
    cores = max(1, args.jobs)
    LOG_DIR.mkdir(parents=True, exist_ok=True)
    COVERAGE_DIR.mkdir(parents=True, exist_ok=True)

    # Expect each test to take its last recorded time, or its time limit
    durations = load_durations()

    def expected(test):
        return durations.get(test.name, float(test.timeout))

    pairs = sorted({(test.build, test.top) for test in tests})
    by_pair = {pair: [t for t in tests if (t.build, t.top) == pair] for pair in pairs}
    heavy = [pair for pair in pairs if pair[1] in HEAVY_TOPS]
    say(f"building {len(pairs)} testbench(es) and running {len(tests)} test(s) on {cores} core(s)")

    scheduler = Scheduler(cores)
    results = {}
    built = {}
    runnable = sum(1 for _ in tests)
    counter = {"done": 0}
    print_lock = threading.Lock()

    def test_done(test):
        def done(result):
            if result[0] is None and isinstance(result[1], OSError):
                result = (f"could not run: {result[1]}", LOG_DIR / f"{test.name}.log", 0.0)
            reason, log_path, seconds = result
            results[test.name] = (reason, log_path, seconds)
            with print_lock:
                counter["done"] += 1
                where = f"[{counter['done']}/{runnable}]"
                if reason is None:
                    note = " (listed as known-fail)" if test.known_fail else ""
                    say(f"  {where} PASS {test.name} in {seconds:.1f} s{note}")
                else:
                    label = "KNOWN-FAIL" if test.known_fail else "FAIL"
                    say(f"  {where} {label} {test.name}: {reason}, log {relative(log_path)}")
        return done

    def build_done(build):
        pair = (build.name, build.top)

        def done(result):
            ok = result is True
            build.release()
            built[pair] = build
            with print_lock:
                if build.reused:
                    state = "up to date"
                elif ok:
                    state = (f"built in {build.verilate_seconds:.0f} s + "
                             f"{build.compile_seconds:.0f} s (Verilator + C++)")
                else:
                    state = "BUILD FAILED"
                    if build.timed_out:
                        state += f", stopped by the wall-clock limit of {BUILD_TIMEOUT} s,"
                    state += f" log {relative(build.log_path)}"
                say(f"  {pair[0]}/{pair[1]} {state}")
                if args.builds_done and len(built) == len(pairs):
                    args.builds_done.write_text("every build finished\n")
            for test in by_pair[pair]:
                if ok:
                    scheduler.add(expected(test), 1,
                                  lambda test=test: run_test(test, build, args.timeout, coverage),
                                  test_done(test))
                else:
                    results[test.name] = ("build failed", build.log_path, 0.0)
                    with print_lock:
                        counter["done"] += 1
                        say(f"  [{counter['done']}/{runnable}] FAIL {test.name}: build failed")
        return done

    def verilated(build, cost, hold, jobs):
        def done(result):
            if result == LOCKED:
                with print_lock:
                    say(f"  {build.name}/{build.top} waits for the build of another runner")
                scheduler.park(lambda: build.take_lock(wait=True), cost, 1, build.verilate,
                               verilated(build, cost, hold, jobs))
            elif result is True and not build.reused:
                scheduler.add(cost, hold, lambda: build.compile(jobs), build_done(build))
            else:
                build_done(build)(result)
        return done

    # Verilator runs on one core, so every build holds one core while it
    # verilates. Start the heavy testbenches first, and give their compiles
    # half the cores each. Rank every other build by its own time plus its
    # longest test, so that the long top-level tests start before the unit
    # testbenches are built. Below four cores a compile holds one core but
    # runs two jobs, so that a core never waits for two to come free.
    for pair in pairs:
        longest = max(expected(t) for t in by_pair[pair])
        if pair in heavy:
            jobs = max(2, cores // max(1, len(heavy)))
            cost = 1e9 + longest
        else:
            jobs = min(2, cores)
            cost = UNIT_BUILD_TIME + longest
        hold = jobs if cores >= 4 else 1
        opt = BUILD_OPT.get(pair[0], DEFAULT_OPT) if args.opt is None else args.opt
        build = Build(*pair, opt, coverage)
        scheduler.add(cost, 1, build.verilate, verilated(build, cost, hold, jobs))
    scheduler.run()

    # Record the times for the next run and the verdicts for the coverage run
    durations.update({name: round(seconds, 1) for name, (reason, _, seconds) in results.items()
                      if reason is None})
    DURATIONS.write_text(json.dumps(durations, indent=1, sort_keys=True) + "\n")
    try:
        verdicts = json.loads(RESULTS.read_text())
    except (OSError, ValueError):
        verdicts = {}
    verdicts.update({name: reason for name, (reason, _, _) in results.items()})
    RESULTS.write_text(json.dumps(verdicts, indent=1, sort_keys=True) + "\n")

    # Summarize
    say("build times: " + ", ".join(
        f"{b}/{t} " + ("reused" if built[(b, t)].reused else
                       f"{built[(b, t)].verilate_seconds + built[(b, t)].compile_seconds:.0f} s")
        for b, t in pairs))
    say(f"finished in {time.monotonic() - started:.0f} s")
    passed = [t for t in tests if results[t.name][0] is None]
    failed = [t for t in tests if results[t.name][0] is not None]
    unexpected = [t for t in failed if not t.known_fail]
    known = [t for t in failed if t.known_fail]
    if unexpected:
        say("failed:")
        for test in unexpected:
            reason, log_path, _ = results[test.name]
            say(f"  {test.name} ({reason}) log {relative(log_path)}")
    if known:
        say("known failures:")
        for test in known:
            reason, log_path, _ = results[test.name]
            say(f"  {test.name} ({reason}) log {relative(log_path)}")
    say(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if (unexpected or errors) else 0


if __name__ == "__main__":
    sys.exit(main())

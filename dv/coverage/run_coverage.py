#!/usr/bin/env python3
# Cayuga-ACL coverage run

import argparse
import fnmatch
import re
import shutil
import subprocess
import sys
import time
from collections import defaultdict
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
WORK = ROOT / "build" / "coverage"
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
TARGET = 90.0

TOP_TESTS = ["reg_access", "first_keys", "cmd_errors", "basic_classify", "throughput",
             "flip_traffic", "flip_stall", "flip_behind_write", "corners", "slot_adjacent",
             "counters", "reset_traffic"]
TOP_RUNS = [f"acl_{name}{suffix}" for suffix in ("", "_min") for name in TOP_TESTS]
UNIT_RUNS = ["wrappers", "frontend_unit", "trie_unit", "engine_unit", "engine_unit_min",
             "match_unit", "match_unit_min", "formal_sim"]

say = run_tests.say


def build(build_name, top, jobs):
    out = WORK / build_name / top
    out.mkdir(parents=True, exist_ok=True)
    log_path = out / "build.log"
    command = ["verilator", *run_tests.VERILATOR_FLAGS, "--coverage-line", "--coverage-user",
               "--build-jobs", str(jobs), "--top-module", top, "-Mdir", out, "-o", f"V{top}",
               "-F", run_tests.RTL_LISTS[build_name], "-F", run_tests.TB_DIR / f"{top}.f"]
    start = time.monotonic()
    code, timed_out = run_tests.run_logged(command, log_path, run_tests.BUILD_TIMEOUT)
    ok = code == 0 and not timed_out and (out / f"V{top}").is_file()
    return ok, log_path, time.monotonic() - start


def run_test(test):
    binary = WORK / test.build / test.top / f"V{test.top}"
    log_path = WORK / "logs" / f"{test.name}.log"
    data = WORK / "data" / f"{test.name}.dat"
    data.unlink(missing_ok=True)
    command = [binary, f"+verilator+seed+{test.seed}", "+verilator+rand+reset+2",
               f"+verilator+coverage+file+{data}", *test.plusargs]
    start = time.monotonic()

    # Allow for the instrumentation, which slows every test down
    code, timed_out = run_tests.run_logged(command, log_path, 2 * test.timeout)
    reason = run_tests.judge(code, timed_out, log_path)
    if reason is None and not data.is_file():
        reason = "no coverage data written"
    return reason, data, time.monotonic() - start


def parse_point(text):
    fields = {}
    for item in text.split("\x01")[1:]:
        key, _, value = item.partition("\x02")
        fields[key] = value
    return fields


# Read merged points, one per source location over every instance
def read_points(path):
    points = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for line in path.read_text(errors="replace").splitlines():
        match = pattern.match(line)
        if not match:
            continue
        fields = parse_point("\x01" + match.group(1).lstrip("\x01"))
        source = Path(fields.get("f", ""))
        if not source.is_absolute():
            source = ROOT / source
        try:
            name = source.resolve().relative_to(ROOT).as_posix()
        except ValueError:
            continue
        if not name.startswith("rtl/"):
            continue
        key = (name, int(fields.get("l", 0)), fields.get("n", ""), fields.get("t", ""),
               fields.get("o", ""), fields.get("S", fields.get("l", "0")))
        points[key] = points.get(key, 0) + int(match.group(2))
    return points


def span_lines(span):
    for part in span.split(","):
        first, _, last = part.partition("-")
        if first.isdigit():
            yield from range(int(first), int(last or first) + 1)


def read_exclusions():
    rules, errors = [], []
    if not EXCLUSIONS.is_file():
        return rules, errors
    for number, raw in enumerate(EXCLUSIONS.read_text().splitlines(), start=1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 2)
        if len(fields) < 3:
            errors.append(f"{EXCLUSIONS.name}:{number}: needs file, where and a reason")
            continue
        rules.append({"file": fields[0], "where": fields[1], "reason": fields[2],
                      "line": number, "used": 0})
    return rules, errors


def excluded(rule, key, sources):
    name, line, _, kind, comment, _ = key
    if not fnmatch.fnmatchcase(name, rule["file"]):
        return False
    where = rule["where"]
    if where.startswith("cover:"):
        return kind == "user" and comment == where[6:]
    if kind == "user":
        return False
    if where.startswith("/") and where.endswith("/"):
        text = sources[name][line - 1] if 0 < line <= len(sources[name]) else ""
        return re.search(where[1:-1], text) is not None
    first, _, last = where.partition("-")
    return int(first) <= line <= int(last or first)


def ranges(numbers):
    spans = []
    for number in sorted(numbers):
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ",".join(str(a) if a == b else f"{a}-{b}" for a, b in spans)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description="Measure line, branch and cover point coverage.")
    parser.add_argument("--jobs", type=int, default=4, help="parallel jobs (default: 4)")
    parser.add_argument("--units", action="store_true", help="add the cheap unit tests")
    parser.add_argument("--no-build", action="store_true", help="reuse the existing builds")
    args = parser.parse_args()
    started = time.monotonic()
    problems = []

    # Select the tests
    tests, errors = run_tests.parse_list(run_tests.TEST_LIST)
    problems += errors
    wanted = TOP_RUNS + (UNIT_RUNS if args.units else [])
    by_name = {test.name: test for test in tests}
    problems += [f"test {name} not in {run_tests.TEST_LIST.name}" for name in wanted
                 if name not in by_name]
    tests = [by_name[name] for name in wanted if name in by_name]
    for tool in ("verilator", "verilator_coverage"):
        if shutil.which(tool) is None:
            problems.append(f"{tool} not found")
    if problems:
        for problem in problems:
            say(f"error: {problem}")
        say(f"0 passed, {len(problems)} failed")
        return 1

    # Build each testbench with coverage
    pairs = sorted({(test.build, test.top) for test in tests})
    built = {pair: (WORK / pair[0] / pair[1] / f"V{pair[1]}").is_file() for pair in pairs}
    if not args.no_build:
        parallel = min(len(pairs), args.jobs)
        say(f"building {len(pairs)} testbench(es) with coverage, {parallel} at a time")
        with ThreadPoolExecutor(max_workers=parallel) as pool:
            futures = {pool.submit(build, *pair, max(1, args.jobs // parallel)): pair
                       for pair in pairs}
            for future in as_completed(futures):
                ok, log_path, seconds = future.result()
                built[futures[future]] = ok
                say(f"  {'built' if ok else 'BUILD FAILED'} {'/'.join(futures[future])} "
                    f"in {seconds:.0f} s" + ("" if ok else f", log {log_path}"))
    problems += [f"build {'/'.join(pair)} failed" for pair in pairs if not built[pair]]

    # Run the tests, each into its own data file
    (WORK / "logs").mkdir(parents=True, exist_ok=True)
    (WORK / "data").mkdir(parents=True, exist_ok=True)
    runnable = [test for test in tests if built[(test.build, test.top)]]
    say(f"running {len(runnable)} test(s) on {args.jobs} job(s)")
    data_files = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_test, test): test for test in runnable}
        for done, future in enumerate(as_completed(futures), start=1):
            test = futures[future]
            reason, data, seconds = future.result()
            if reason is None:
                data_files.append(data)
                say(f"  [{done}/{len(runnable)}] PASS {test.name} in {seconds:.1f} s")
            else:
                problems.append(f"test {test.name}: {reason}")
                say(f"  [{done}/{len(runnable)}] FAIL {test.name}: {reason}")

    # Merge and annotate
    merged = WORK / "merged.dat"
    annotated = WORK / "annotated"
    shutil.rmtree(annotated, ignore_errors=True)
    say(f"merging {len(data_files)} data file(s) into {merged.relative_to(ROOT)}")
    for command in (["verilator_coverage", "--write", merged, *sorted(data_files)],
                    ["verilator_coverage", "--annotate", annotated, merged]):
        result = subprocess.run([str(c) for c in command], cwd=ROOT, capture_output=True, text=True)
        if result.returncode != 0:
            problems.append(f"{command[1]} failed: {result.stderr.strip()[-300:]}")
    if not merged.is_file() or not data_files:
        problems.append("no merged coverage data")
        points = {}
    else:
        points = read_points(merged)

    # Apply the exclusions
    rules, errors = read_exclusions()
    problems += errors
    sources = {name: (ROOT / name).read_text().splitlines() for name in {key[0] for key in points}}
    reasons = {}
    for key in points:
        for rule in rules:
            if excluded(rule, key, sources):
                rule["used"] += 1
                reasons[key] = rule
                break
    problems += [f"{EXCLUSIONS.name}:{rule['line']}: matches no coverage point"
                 for rule in rules if points and not rule["used"]]

    # Tabulate per file, a source line counting as hit only when every block on it was
    totals = defaultdict(lambda: [0, 0, 0, 0, 0])
    line_counts = {}
    missed = defaultdict(set)
    for key, count in points.items():
        name, line, _, kind, _, span = key
        if kind == "user":
            continue
        if key in reasons:
            totals[name][4] += 1
        elif kind == "branch":
            totals[name][2] += 1
            totals[name][3] += count > 0
            if count == 0:
                missed[name].add(line)
        else:
            for number in span_lines(span):
                line_counts[(name, number)] = min(count, line_counts.get((name, number), count))
    for (name, number), count in line_counts.items():
        totals[name][0] += 1
        totals[name][1] += count > 0
        if count == 0:
            missed[name].add(number)
    say("")
    say(f"{'file':32} {'lines':>15} {'branches':>15} {'excluded':>8}")
    grand = [0, 0, 0, 0, 0]
    for name in sorted(totals):
        row = totals[name]
        grand = [a + b for a, b in zip(grand, row)]
        say(f"{name:32} {row[1]:>5}/{row[0]:<5} {percent(row[1], row[0]):5.1f}%"
            f" {row[3]:>5}/{row[2]:<5} {percent(row[3], row[2]):5.1f}% {row[4]:>8}")
    line_total = percent(grand[1], grand[0])
    branch_total = percent(grand[3], grand[2])
    say(f"{'total':32} {grand[1]:>5}/{grand[0]:<5} {line_total:5.1f}%"
        f" {grand[3]:>5}/{grand[2]:<5} {branch_total:5.1f}% {grand[4]:>8}")

    # Record uncovered lines
    report = WORK / "uncovered.txt"
    report.write_text("".join(f"{name} {ranges(missed[name])}\n" for name in sorted(missed)))
    say(f"uncovered lines in {report.relative_to(ROOT)}, annotated sources in "
        f"{annotated.relative_to(ROOT)}")

    # List the cover points
    covers = defaultdict(int)
    cover_keys = {}
    for key, count in points.items():
        if key[3] == "user":
            covers[key[0], key[4]] += count
            cover_keys[key[0], key[4]] = key
    say("")
    say(f"{'cover point':28} {'where':32} {'hits':>10}")
    unhit = []
    for cover in sorted(covers, key=lambda item: cover_keys[item][:2]):
        key = cover_keys[cover]
        note = ""
        if key in reasons:
            note = "  excluded"
        elif covers[cover] == 0:
            note = "  NOT HIT"
            unhit.append(cover)
        say(f"{cover[1]:28} {key[0] + ':' + str(key[1]):32} {covers[cover]:>10}{note}")

    # Judge
    checks = [
        (f"line coverage {line_total:.1f}% >= {TARGET:.0f}%", bool(grand[0]) and line_total >= TARGET),
        (f"branch coverage {branch_total:.1f}% >= {TARGET:.0f}%",
         bool(grand[2]) and branch_total >= TARGET),
        (f"every cover point hit ({len(unhit)} not hit)", bool(covers) and not unhit),
    ]
    checks += [(f"could not run: {problem}", False) for problem in problems]
    say("")
    for text, ok in checks:
        say(f"{'PASS' if ok else 'FAIL'} {text}")
    passed = sum(ok for _, ok in checks)
    say(f"finished in {time.monotonic() - started:.0f} s")
    say(f"{passed} passed, {len(checks) - passed} failed")
    return 0 if passed == len(checks) else 1


if __name__ == "__main__":
    sys.exit(main())

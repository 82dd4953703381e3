#!/usr/bin/env python3
# Cayuga-ACL coverage run

import argparse
import fnmatch
import json
import os
import re
import shutil
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
WORK = ROOT / "build" / "coverage"
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
TARGET = 90.0
# Blocks whose files are judged apart, by file name
BLOCKS = {
    "classifier": lambda name: not name.startswith("rtl/cay_route"),
    "route": lambda name: name.startswith("rtl/cay_route"),
}
TOPS = run_tests.COVERAGE_TOPS

say = run_tests.say


# Run the top-level tests, which write their data as they pass
def run_tests_for(tests, jobs):
    command = [sys.executable, str(ROOT / "dv" / "run_tests.py"), "--jobs", str(jobs),
               *[f"[{test.name[0]}]{test.name[1:]}" for test in tests]]
    say("$ " + " ".join(command[1:]))
    process = subprocess.run(command, cwd=ROOT, stdin=subprocess.DEVNULL)
    return process.returncode


# Take each test's verdict from the last test run
def read_results():
    try:
        return json.loads(run_tests.RESULTS.read_text())
    except (OSError, ValueError):
        return {}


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
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1,
                        help="cores for the test run (default: all)")
    parser.add_argument("--reuse", action="store_true",
                        help="take the data of the last test run instead of running the tests")
    args = parser.parse_args()
    started = time.monotonic()
    problems = []

    # Select every top-level test of the list
    tests, errors = run_tests.parse_list(run_tests.TEST_LIST)
    problems += errors
    tests = [test for test in tests if test.top in TOPS]
    if not tests:
        problems.append(f"no test of {', '.join(sorted(TOPS))} in {run_tests.TEST_LIST.name}")
    for tool in ("verilator", "verilator_coverage"):
        if shutil.which(tool) is None:
            problems.append(f"{tool} not found")
    if problems:
        for problem in problems:
            say(f"error: {problem}")
        say(f"0 passed, {len(problems)} failed")
        return 1

    # Run the tests unless the last test run already did
    if args.reuse:
        say(f"reusing the data of the last test run in {run_tests.COVERAGE_DIR.relative_to(ROOT)}")
    else:
        say(f"running {len(tests)} test(s) with coverage on {args.jobs} job(s)")
        run_tests_for(tests, args.jobs)

    # Collect the data of every test that passed
    verdicts = read_results()
    data_files = []
    for test in tests:
        data = run_tests.coverage_file(test)
        binary = run_tests.build_dir(test.build, test.top) / f"V{test.top}"
        if test.name not in verdicts:
            problems.append(f"test {test.name} has no result from the last test run")
        elif verdicts[test.name] is not None:
            if not test.known_fail:
                problems.append(f"test {test.name} failed: {verdicts[test.name]}")
            say(f"  {test.name}: failed, its data is left out")
        elif not data.is_file():
            problems.append(f"test {test.name} wrote no coverage data")
        elif binary.is_file() and data.stat().st_mtime < binary.stat().st_mtime:
            problems.append(f"coverage data of {test.name} is older than its testbench")
        else:
            data_files.append(data)

    # Merge and annotate
    WORK.mkdir(parents=True, exist_ok=True)
    merged = WORK / "merged.dat"
    annotated = WORK / "annotated"
    shutil.rmtree(annotated, ignore_errors=True)
    say(f"merging {len(data_files)} data file(s) into {merged.relative_to(ROOT)}")
    merged.unlink(missing_ok=True)
    commands = [["verilator_coverage", "--write", merged, *sorted(data_files)],
                ["verilator_coverage", "--annotate", annotated, merged]]
    for command in commands if data_files else []:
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

    # Total each block apart, the shared wrappers counting with the classifier
    block_totals = {}
    for block, test in BLOCKS.items():
        row = [0, 0, 0, 0, 0]
        for name in totals:
            if test(name):
                row = [a + b for a, b in zip(row, totals[name])]
        block_totals[block] = row
        say(f"{'total ' + block:32} {row[1]:>5}/{row[0]:<5} {percent(row[1], row[0]):5.1f}%"
            f" {row[3]:>5}/{row[2]:<5} {percent(row[3], row[2]):5.1f}% {row[4]:>8}")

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
    checks = []
    for block, row in block_totals.items():
        lines_hit = percent(row[1], row[0])
        branches_hit = percent(row[3], row[2])
        checks += [
            (f"{block} line coverage {lines_hit:.1f}% >= {TARGET:.0f}%",
             bool(row[0]) and lines_hit >= TARGET),
            (f"{block} branch coverage {branches_hit:.1f}% >= {TARGET:.0f}%",
             bool(row[2]) and branches_hit >= TARGET),
        ]
    checks.append((f"every cover point hit ({len(unhit)} not hit)", bool(covers) and not unhit))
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

#!/usr/bin/env python3
# Mutant runner

import argparse
import hashlib
import json
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.tsv"
PROOFS = ROOT / "dv" / "mutants" / "eqy"
WORK = ROOT / "build" / "mutants"
REFERENCE = WORK / "reference"
EQY_TIMEOUT = 900
SKIPPED = ("mutants", "__pycache__")

say = run_tests.say


def load_table(path=TABLE):
    lines = path.read_text().splitlines()
    fields = lines[0].split("\t")
    return [dict(zip(fields, line.split("\t"))) for line in lines[1:] if line.strip()]


# A row may name several tests joined by "+", and a mutant is killed when any fails
def row_tests(row):
    return row["test"].split("+")


def load_waivers():
    if not WAIVERS.exists():
        return {}
    rows = [line.split("\t", 1) for line in WAIVERS.read_text().splitlines()[1:] if line.strip()]
    return {row[0]: row[1] for row in rows}


# Check that the stated line of the unmutated tree still holds the old text
def check_line(row):
    path = ROOT / row["file"]
    if not path.is_file():
        return f"{row['file']} not found"
    lines = path.read_text().splitlines()
    number = int(row["line"])
    if number > len(lines):
        return f"{row['file']} has no line {number}"
    found = lines[number - 1].split("//")[0].strip()
    if found != row["old"]:
        return f"{row['file']}:{number} holds '{found}', not the old text '{row['old']}'"
    return None


def copy_tree(copy):
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for folder in ("rtl", "dv"):
        shutil.copytree(ROOT / folder, copy / folder, ignore=shutil.ignore_patterns(*SKIPPED))


# Hash the files that a copy takes from the tree
def tree_digest(tree):
    digest = hashlib.sha256()
    for folder in ("rtl", "dv"):
        for path in sorted((tree / folder).rglob("*")):
            name = path.relative_to(tree)
            if path.is_file() and not set(SKIPPED) & set(name.parts):
                digest.update(f"{name}\0".encode() + path.read_bytes())
    return digest.hexdigest()


# Apply one fault to its own copy of the tree, keeping the line's comment.
# None means that the tree changed after the reference run started.
def make_copy(row, source=None):
    copy = WORK / row["id"]
    copy_tree(copy)
    if source is not None and tree_digest(copy) != source:
        return None
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    text = lines[index]
    indent = text[:len(text) - len(text.lstrip())]
    comment = text[text.index("//"):] if "//" in text else "\n"
    lines[index] = indent + row["new"] + (" " + comment if comment != "\n" else "\n")
    path.write_text("".join(lines))
    return copy


# Build and run tests in a tree exactly as make test does, so that every
# object file that a fault leaves unchanged comes out of the shared ccache
def runner(tree, jobs, names, timeout, log_path, options=()):
    patterns = [f"[{name[0]}]{name[1:]}" for name in names]
    command = [sys.executable, "dv/run_tests.py", "--jobs", str(jobs), *options, *patterns]
    if timeout:
        command += ["--timeout", str(timeout)]
    env = dict(os.environ)
    env.setdefault("CCACHE_DIR", str(run_tests.CACHE_DIR))
    result = subprocess.run(command, cwd=tree, capture_output=True, text=True,
                            stdin=subprocess.DEVNULL, env=env)
    output = result.stdout + result.stderr
    log_path.write_text(output)
    return output


# Run every test that the table names on the unmutated tree, because a kill
# means nothing when the test fails without the fault. The testbenches are
# those of make test in build/test: a build that make test has made (or is
# making) is reused when its stamp matches the tree, and one that it has not
# is made there for it to reuse. Only the logs and verdicts go to
# build/mutants/reference.
def run_reference(names, jobs, timeout):
    shutil.rmtree(REFERENCE, ignore_errors=True)
    REFERENCE.mkdir(parents=True)
    verdict_file = REFERENCE / "results.json"
    runner(ROOT, jobs, names, timeout, REFERENCE / "run.log", ["--work", str(REFERENCE)])
    try:
        verdicts = json.loads(verdict_file.read_text())
    except (OSError, ValueError):
        verdicts = {}
    return {name: verdicts.get(name, "not run") for name in names}


def run_mutant(row, jobs, timeout, source):
    copy = make_copy(row, source)
    if copy is None:
        return "tree changed since the reference run"
    output = runner(copy, jobs, row_tests(row), timeout, copy / "run.log")
    if "BUILD FAILED" in output:
        return "no build"
    summary = re.findall(r"^(\d+) passed, (\d+) failed$", output, re.M)
    if not summary:
        return "no summary"
    passed, failed = map(int, summary[-1])
    if failed and "stopped by the wall-clock limit" in output:
        return "stopped by the wall-clock limit"
    if failed == 0 and passed == 0:
        return "no test run"
    if not failed:
        return "survived"

    # Drop the objects of a killed mutant and keep its logs
    for path in (copy / "build" / "test").glob("*/*/*"):
        if path.suffix in (".o", ".a", ".gch") or path.name.startswith("V") and not path.suffix:
            path.unlink()
    return "killed"


# Prove the mutant equivalent to the unmutated unit with eqy
def run_proof(row, proof):
    copy = make_copy(row)
    (copy / "gold").symlink_to(ROOT)
    log_path = copy / "eqy.log"
    command = ["eqy", "-f", "-j", "1", "-d", "eqy", str(proof)]
    try:
        with open(log_path, "w") as log:
            code = subprocess.run(command, cwd=copy, stdout=log, stderr=subprocess.STDOUT,
                                  stdin=subprocess.DEVNULL, timeout=EQY_TIMEOUT).returncode
    except FileNotFoundError:
        return "eqy not found"
    except subprocess.TimeoutExpired:
        return f"proof stopped by the wall-clock limit of {EQY_TIMEOUT} s"
    output = log_path.read_text(errors="replace")
    if code == 0 and re.search(r"DONE \(PASS, rc=0\)", output):
        return "equivalent"
    return "not proved"


def main():
    parser = argparse.ArgumentParser(description="Run the mutants of dv/mutants/mutants.tsv")
    parser.add_argument("units", nargs="*", help="units to run (default: all)")
    parser.add_argument("--ids", nargs="*", help="run only these rows")
    parser.add_argument("--table", type=Path, default=TABLE,
                        help="mutant table (default: dv/mutants/mutants.tsv)")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1,
                        help="cores to use (default: all)")
    parser.add_argument("--timeout", type=int,
                        help="wall-clock limit per test in seconds (default: the test runner's)")
    args = parser.parse_args()
    started = time.monotonic()
    jobs = max(1, args.jobs)

    rows = [row for row in load_table(args.table.resolve()) if not args.units or row["unit"] in args.units]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    waivers = load_waivers()
    tests, errors = run_tests.parse_list(run_tests.TEST_LIST)
    for error in errors:
        say(f"error: {error}")
    listed = {test.name: test for test in tests}
    outcome = {}

    def report(row, state, how, seconds):
        if state == "survived" and row["id"] in waivers:
            state = "waived"
        outcome[row["id"]] = state
        say(f"  {row['id']} {row['unit']:8s} {row['file']}:{row['line']} {how} "
            f"{state} in {seconds:.0f} s")

    # Check every row before any build, and fail a row whose line has moved
    simulated = []
    proved = []
    for row in rows:
        problem = check_line(row)
        missing = [name for name in row_tests(row) if name not in listed]
        if problem is None and not (PROOFS / f"{row['id']}.eqy").is_file() and missing:
            problem = f"test '{missing[0]}' is not in {run_tests.relative(run_tests.TEST_LIST)}"
        if problem:
            say(f"error: {row['id']} {problem}")
            report(row, "table out of date", "-", 0)
        elif (PROOFS / f"{row['id']}.eqy").is_file():
            proved.append(row)
        else:
            simulated.append(row)

    # Start the mutants of the largest testbench first
    simulated.sort(key=lambda row: (listed[row_tests(row)[0]].top not in run_tests.HEAVY_TOPS,
                                    row["id"]))
    names = sorted({name for row in simulated for name in row_tests(row)})
    say(f"running {len(rows)} mutant(s), {len(proved)} of them by eqy proof, "
        f"{len(simulated)} against {len(names)} test(s) on {jobs} core(s)")

    # Take the digest before the reference run, so that every mutant copy is
    # checked against the tree on which its test passed unmutated
    reference = {}
    source = tree_digest(ROOT)
    if simulated:
        start = time.monotonic()
        reference = run_reference(names, jobs, args.timeout)
        for name in names:
            state = "passed" if reference[name] is None else f"failed ({reference[name]})"
            say(f"  reference {name} {state}")
        say(f"  reference builds and tests in {time.monotonic() - start:.0f} s, "
            f"log {run_tests.relative(REFERENCE / 'run.log')}")

    def work(row):
        start = time.monotonic()
        proof = PROOFS / f"{row['id']}.eqy"
        if proof.is_file():
            return row, run_proof(row, proof), "eqy", time.monotonic() - start
        if any(reference.get(name) is not None for name in row_tests(row)):
            return row, "reference test fails", row["test"], 0.0
        return row, run_mutant(row, 1, args.timeout, source), row["test"], \
            time.monotonic() - start

    with ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(work, row) for row in simulated + proved]
        for future in as_completed(futures):
            report(*future.result())

    killed = sum(state == "killed" for state in outcome.values())
    equivalent = sum(state == "equivalent" for state in outcome.values())
    waived = sum(state == "waived" for state in outcome.values())
    bad = sorted(key for key, state in outcome.items()
                 if state not in ("killed", "equivalent", "waived"))
    say(f"{killed} killed, {equivalent} proved equivalent, {waived} waived, "
        f"{len(bad)} not caught: {' '.join(bad) if bad else 'none'}")
    say(f"finished in {time.monotonic() - started:.0f} s")
    say(f"{len(outcome) - len(bad)} passed, {len(bad)} failed")
    return 1 if bad or errors else 0


if __name__ == "__main__":
    sys.exit(main())

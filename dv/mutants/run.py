#!/usr/bin/env python3
# Mutant runner

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.tsv"
PROOFS = ROOT / "dv" / "mutants" / "eqy"
WORK = ROOT / "build" / "mutants"
EQY_TIMEOUT = 900


def say(text):
    print(text, flush=True)


def load_table():
    lines = TABLE.read_text().splitlines()
    fields = lines[0].split("\t")
    return [dict(zip(fields, line.split("\t"))) for line in lines[1:] if line.strip()]


def load_waivers():
    if not WAIVERS.exists():
        return {}
    rows = [line.split("\t", 1) for line in WAIVERS.read_text().splitlines()[1:] if line.strip()]
    return {row[0]: row[1] for row in rows}


# Apply one fault to a copy of the tree
def apply(row, copy):
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    matches = [index for index, text in enumerate(lines) if text.split("//")[0].strip() == row["old"]]
    if not matches:
        return "line gone"
    index = min(matches, key=lambda item: abs(item + 1 - number))
    text = lines[index]
    indent = text[:len(text) - len(text.lstrip())]
    comment = text[text.index("//"):] if "//" in text else "\n"
    lines[index] = indent + row["new"] + (" " + comment if comment != "\n" else "\n")
    path.write_text("".join(lines))
    return None


def make_copy(row):
    copy = WORK / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for folder in ("rtl", "dv"):
        shutil.copytree(ROOT / folder, copy / folder, ignore=shutil.ignore_patterns("mutants"))
    return copy, apply(row, copy)


# Run the row's test on its own copy
def run_test(row, jobs, timeout):
    copy, problem = make_copy(row)
    if problem:
        return problem, ""

    # Build at -O0, because every mutant's test runs for seconds and its build
    # takes minutes. A one-character class makes the runner match the name
    # exactly.
    pattern = f"[{row['test'][0]}]{row['test'][1:]}"
    command = [sys.executable, "dv/run_tests.py", "--jobs", str(jobs), "--opt", "0",
               "--no-coverage", "--timeout", str(timeout), pattern]
    result = subprocess.run(command, cwd=copy, capture_output=True, text=True,
                            stdin=subprocess.DEVNULL)
    output = result.stdout + result.stderr
    (copy / "run.log").write_text(output)
    if "BUILD FAILED" in output:
        return "no build", output
    summary = re.findall(r"^(\d+) passed, (\d+) failed$", output, re.M)
    if not summary:
        return "no summary", output
    passed, failed = map(int, summary[-1])
    if failed and re.search(r"FAIL \S+: time-out", output):
        return "time-out", output
    if failed == 0 and passed == 0:
        return "no test run", output
    return ("killed" if failed else "survived"), output


# Prove the mutant equivalent to the unmutated unit with eqy
def run_proof(row, proof):
    copy, problem = make_copy(row)
    if problem:
        return problem, ""
    (copy / "gold").symlink_to(ROOT)
    log_path = copy / "eqy.log"
    command = ["eqy", "-f", "-j", "1", "-d", "eqy", str(proof)]
    try:
        with open(log_path, "w") as log:
            code = subprocess.run(command, cwd=copy, stdout=log, stderr=subprocess.STDOUT,
                                  stdin=subprocess.DEVNULL, timeout=EQY_TIMEOUT).returncode
    except FileNotFoundError:
        return "eqy not found", ""
    except subprocess.TimeoutExpired:
        return "proof time-out", ""
    output = log_path.read_text(errors="replace")
    if code == 0 and re.search(r"DONE \(PASS, rc=0\)", output):
        return "equivalent", output
    return "not proved", output


def main():
    parser = argparse.ArgumentParser(description="Run the mutants of dv/mutants/mutants.tsv")
    parser.add_argument("units", nargs="*", help="units to run (default: all)")
    parser.add_argument("--ids", nargs="*", help="run only these rows")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1,
                        help="cores to use (default: all)")
    parser.add_argument("--timeout", type=int, default=600, help="limit per test in seconds")
    args = parser.parse_args()
    started = time.monotonic()

    rows = [row for row in load_table() if not args.units or row["unit"] in args.units]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    waivers = load_waivers()

    # Start the mutants of the top-level testbench first, because they build
    # the largest model, and give each mutant two cores
    rows.sort(key=lambda row: not row["test"].startswith("acl_"))
    per_mutant = 2 if args.jobs >= 2 else 1
    workers = max(1, args.jobs // per_mutant)
    proofs = sum((PROOFS / f"{row['id']}.eqy").is_file() for row in rows)
    say(f"running {len(rows)} mutant(s), {proofs} of them by eqy proof, "
        f"{workers} at a time on {per_mutant} core(s) each")

    def work(row):
        start = time.monotonic()
        proof = PROOFS / f"{row['id']}.eqy"
        if proof.is_file():
            state, _ = run_proof(row, proof)
            how = "eqy"
        else:
            state, _ = run_test(row, per_mutant, args.timeout)
            how = row["test"]
        return row, state, how, time.monotonic() - start

    outcome = {}
    with ThreadPoolExecutor(max_workers=workers) as pool:
        futures = [pool.submit(work, row) for row in rows]
        for future in as_completed(futures):
            row, state, how, seconds = future.result()
            if state == "survived" and row["id"] in waivers:
                state = "waived"
            outcome[row["id"]] = state
            say(f"  {row['id']} {row['unit']:8s} {row['file']}:{row['line']} {how} "
                f"{state} in {seconds:.0f} s")

    killed = sum(state == "killed" for state in outcome.values())
    equivalent = sum(state == "equivalent" for state in outcome.values())
    waived = sum(state == "waived" for state in outcome.values())
    bad = sorted(key for key, state in outcome.items()
                 if state not in ("killed", "equivalent", "waived"))
    say(f"{killed} killed, {equivalent} proved equivalent, {waived} waived, "
        f"{len(bad)} not caught: {' '.join(bad) if bad else 'none'}")
    say(f"finished in {time.monotonic() - started:.0f} s")
    say(f"{len(outcome) - len(bad)} passed, {len(bad)} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())

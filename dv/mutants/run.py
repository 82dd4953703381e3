#!/usr/bin/env python3
# Mutant runner

import argparse
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.tsv"
WORK = ROOT / "build" / "mutants"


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


# Run the row's test on its own copy
def run(row, timeout):
    copy = WORK / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for folder in ("rtl", "dv"):
        shutil.copytree(ROOT / folder, copy / folder, ignore=shutil.ignore_patterns("mutants"))
    problem = apply(row, copy)
    if problem:
        return row, problem, ""
    # A one-character class makes the runner match the test name exactly
    pattern = f"[{row['test'][0]}]{row['test'][1:]}"
    command = ["python3", "dv/run_tests.py", "--jobs", "2", "--timeout", str(timeout), pattern]
    result = subprocess.run(command, cwd=copy, capture_output=True, text=True)
    output = result.stdout + result.stderr
    (copy / "run.log").write_text(output)
    if "BUILD FAILED" in output:
        return row, "no build", output
    summary = re.findall(r"^(\d+) passed, (\d+) failed$", output, re.M)
    if not summary:
        return row, "no summary", output
    passed, failed = map(int, summary[-1])
    if re.search(r"timed out|TIMEOUT", output) and failed:
        return row, "time-out", output
    return row, ("killed" if failed else "survived"), output


def main():
    parser = argparse.ArgumentParser(description="Run the mutants of dv/mutants/mutants.tsv")
    parser.add_argument("units", nargs="*", help="units to run (default: all)")
    parser.add_argument("--ids", nargs="*", help="run only these rows")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=600)
    args = parser.parse_args()

    rows = [row for row in load_table() if not args.units or row["unit"] in args.units]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    waivers = load_waivers()
    say(f"running {len(rows)} mutant(s), {args.jobs} at a time")
    outcome = {}
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, state, _ in pool.map(lambda item: run(item, args.timeout), rows):
            if state == "survived" and row["id"] in waivers:
                state = "waived"
            outcome[row["id"]] = state
            say(f"  {row['id']} {row['unit']:8s} {row['file']}:{row['line']} {state}")

    killed = sum(state == "killed" for state in outcome.values())
    bad = [key for key, state in outcome.items() if state not in ("killed", "waived")]
    say(f"{killed} killed, {sum(s == 'waived' for s in outcome.values())} waived, "
        f"{len(bad)} not killed: {' '.join(bad) if bad else 'none'}")
    say(f"{killed + len(outcome) - killed - len(bad)} passed, {len(bad)} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())

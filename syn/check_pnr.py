#!/usr/bin/env python3
# Layout pass check

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CLOCK_PORTS = {"clk_i"}

# Path group and delay of each check in the corner reports
CHECKS = (
    ("setup", "max", "clk_i"),
    ("hold", "min", "clk_i"),
    ("recovery", "max", "asynchronous"),
    ("removal", "min", "asynchronous"),
)


class CheckError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise CheckError(f"missing {path}")
    return path.read_text(errors="replace")


def parse_corners(path):
    """Return the net counts and {(corner, delay, group): (slack, endpoint)}."""
    text = read(path)
    match = re.search(r"^nets (\d+) unrouted (\d+)$", text, re.MULTILINE)
    if not match:
        raise CheckError(f"{path}: no net count line")
    nets, unrouted = int(match.group(1)), int(match.group(2))

    slacks = {}
    corner = delay = group = None
    for number, line in enumerate(text.splitlines(), 1):
        header = re.match(r"^corner (\S+) path_delay (max|min)$", line)
        if header:
            corner, delay = header.groups()
            group = None
            continue
        title = re.match(r"^(max|min)_delay/\w+ group (\S.*)$", line)
        if title:
            if title.group(1) != delay:
                raise CheckError(f"{path}: '{line}' under path_delay {delay}")
            group = title.group(2)
            continue
        row = re.match(r"^(\S+) .*\s(-?[\d.]+)\s+\((MET|VIOLATED)\)$", line)
        if row and group:
            if (corner, delay, group) in slacks:
                raise CheckError(f"{path}:{number}: second row for {corner} {delay} {group}")
            slacks[(corner, delay, group)] = (float(row.group(2)), row.group(1))
            group = None
            continue
        # Accept only the table's own header lines, so that a changed report
        # format fails here instead of losing a slack
        if line.strip() == "" or re.match(r"^(nets \d+ unrouted \d+|-+|\s+Required Actual|"
                                          r"Endpoint\s+Delay\s+Delay\s+Slack)$", line):
            continue
        raise CheckError(f"{path}:{number}: unparsed line '{line}'")
    return nets, unrouted, slacks


def parse_paths(path):
    """Return the violating paths of a path report, with their data path delay."""
    found = []
    corner = None
    block = {}
    start_time = None
    for line in read(path).splitlines():
        header = re.match(r"^corner (\S+) path_delay", line)
        if header:
            corner = header.group(1)
            continue
        for key in ("Startpoint", "Endpoint", "Path Group"):
            if line.startswith(key + ": "):
                block[key] = line.split(": ", 1)[1]
        columns = line.split()
        if "clock network delay" in line or "input external delay" in line:
            start_time = None
            continue
        if start_time is None and block.get("Startpoint") and "data arrival" not in line:
            numbers = []
            for column in columns:
                if not re.fullmatch(r"-?[\d.]+", column):
                    break
                numbers.append(float(column))
            if len(numbers) >= 2:
                start_time = numbers[-1]
        arrival = re.match(r"^\s+(-?[\d.]+)\s+data arrival time$", line)
        if arrival and start_time is not None and "data_path" not in block:
            block["data_path"] = round(float(arrival.group(1)) - start_time, 1)
        slack = re.match(r"^\s+(-?[\d.]+)\s+slack \((MET|VIOLATED)\)$", line)
        if slack:
            if slack.group(2) == "VIOLATED":
                found.append(dict(block, corner=corner, slack=float(slack.group(1))))
            block = {}
            start_time = None
    return found


def expand_ports(netlist, top):
    """Return the input and output port bits of the top module."""
    text = read(netlist)
    match = re.search(r"^module\s+%s\b(.*?)^endmodule" % re.escape(top), text,
                      re.MULTILINE | re.DOTALL)
    if not match:
        raise CheckError(f"{netlist}: no module {top}")
    ports = {"input": set(), "output": set()}
    for direction, msb, lsb, names in re.findall(
            r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?([^;]+);", match.group(1), re.MULTILINE):
        for name in (n.strip() for n in names.split(",")):
            if msb == "":
                ports[direction].add(name)
            else:
                low, high = sorted((int(msb), int(lsb)))
                ports[direction].update(f"{name}[{i}]" for i in range(low, high + 1))
    if not ports["input"] or not ports["output"]:
        raise CheckError(f"{netlist}: no ports parsed for {top}")
    return ports


def port_delays(sdc):
    """Return {(kind, min|max): set of port bits} from the written SDC."""
    delays = {}
    pattern = re.compile(r"^set_(input|output)_delay\s.*\s-(min|max)\s.*"
                         r"\[get_ports (?:\{([^}]+)\}|(\S+))\]\s*$")
    for line in read(sdc).splitlines():
        match = pattern.match(line)
        if match:
            kind, bound, braced, plain = match.groups()
            delays.setdefault((kind, bound), set()).add((braced or plain).strip())
    return delays


def check_unit(work, top):
    base = Path("asap7") / work.name / "base"
    results = work / "results" / base
    reports = work / "reports" / base
    logs = work / "logs" / base
    failures = []
    figures = {"unit": work.name}

    # Size and run time
    finish = json.loads(read(logs / "6_report.json"))
    for key, name in (("finish__design__instance__count__stdcell", "cells"),
                      ("finish__design__instance__count__macros", "macros"),
                      ("finish__design__instance__area", "area_um2"),
                      ("finish__design__die__area", "die_um2"),
                      ("finish__design__instance__utilization", "utilization")):
        if key not in finish:
            raise CheckError(f"{logs / '6_report.json'}: no {key}")
        figures[name] = finish[key]
    run = re.search(r"elapsed ([\d.]+) s, peak memory (\d+) kB", read(work / "run_time.txt"))
    if not run:
        raise CheckError(f"{work / 'run_time.txt'}: no run time line")
    figures["minutes"] = round(float(run.group(1)) / 60, 1)
    figures["peak_gb"] = round(int(run.group(2)) / 1024 / 1024, 1)

    # Global routing overflow, from the first congestion table of the log
    table = re.search(r"Final congestion report:.*?^Total\s+\d+\s+\d+\s+[\d.]+%\s+(\d+) /\s+(\d+) /\s+(\d+)$",
                      read(logs / "5_1_grt.log"), re.MULTILINE | re.DOTALL)
    if not table:
        raise CheckError(f"{logs / '5_1_grt.log'}: no congestion table")
    figures["overflow"] = int(table.group(3))
    if figures["overflow"] != 0:
        failures.append(f"{figures['overflow']} global routing overflows")

    # Routing and router DRC
    route = json.loads(read(logs / "5_2_route.json"))
    key = "detailedroute__route__drc_errors"
    if key not in route:
        raise CheckError(f"{logs / '5_2_route.json'}: no {key}")
    figures["drc"] = route[key]
    if route[key] != 0:
        failures.append(f"{route[key]} router DRC violations")
    nets, unrouted, slacks = parse_corners(reports / "cay_route_corners.rpt")
    figures["nets"] = nets
    figures["unrouted"] = unrouted
    if nets == 0 or unrouted != 0:
        failures.append(f"{unrouted} of {nets} nets unrouted")

    # Slack at each corner after routing, of the required groups and of any
    # other group the report holds, such as clock gating checks
    for corner in CORNERS:
        for check, delay, group in CHECKS:
            if (corner, delay, group) not in slacks:
                raise CheckError(f"{reports / 'cay_route_corners.rpt'}: no {check} slack at {corner}")
            figures[f"{check}_{corner}"] = slacks[(corner, delay, group)][0]
    for (corner, delay, group), (slack, endpoint) in sorted(slacks.items()):
        if corner not in CORNERS:
            raise CheckError(f"{reports / 'cay_route_corners.rpt'}: unknown corner {corner}")
        if (delay, group) not in {(d, g) for _, d, g in CHECKS}:
            figures[f"{delay}_{group.replace(' ', '_')}_{corner}"] = slack
        if slack < 0:
            failures.append(f"{delay} delay group {group} slack {slack} ps at {corner}, endpoint {endpoint}")

    # Reset recovery and removal after clock tree synthesis
    _, _, cts_slacks = parse_corners(reports / "cay_cts_corners.rpt")
    for corner in CORNERS:
        for check, delay, group in CHECKS[2:]:
            if (corner, delay, group) not in cts_slacks:
                raise CheckError(f"{reports / 'cay_cts_corners.rpt'}: no {check} slack at {corner}")
            slack, endpoint = cts_slacks[(corner, delay, group)]
            figures[f"cts_{check}_{corner}"] = slack
            if slack < 0:
                failures.append(f"{check} slack {slack} ps at {corner} after CTS, endpoint {endpoint}")

    # Minimum and maximum delay on every port
    ports = expand_ports(results / "6_final.v", top)
    delays = port_delays(results / "6_final.sdc")
    for direction, kind in (("input", "input"), ("output", "output")):
        for bound in ("min", "max"):
            missing = ports[direction] - CLOCK_PORTS - delays.get((kind, bound), set())
            if missing:
                failures.append(f"{len(missing)} {direction} ports without {bound} delay, "
                                f"for example {sorted(missing)[0]}")
    figures["ports"] = len(ports["input"]) + len(ports["output"])

    # Violating paths as cases for the RTL
    if any("slack" in failure for failure in failures):
        for case in parse_paths(reports / "cay_route_paths.rpt"):
            failures.append(f"path {case.get('corner')} {case.get('Path Group')}: "
                            f"from {case.get('Startpoint')} to {case.get('Endpoint')}, "
                            f"slack {case['slack']} ps, data path {case.get('data_path')} ps")
    return figures, failures


def main():
    parser = argparse.ArgumentParser(description="Check layout results against the pass criteria.")
    parser.add_argument("work", nargs="+",
                        help="ORFS work folder of each unit, named after its top module "
                             "or followed by :MODULE")
    args = parser.parse_args()

    failed = 0
    for argument in args.work:
        folder, _, module = argument.partition(":")
        work = Path(folder)
        print(f"== check {work.name}", flush=True)
        try:
            figures, failures = check_unit(work, module or work.name)
        except (CheckError, ValueError, json.JSONDecodeError) as error:
            print(f"  FAIL: {error}")
            failed += 1
            continue
        print("  " + ", ".join(f"{key} {value}" for key, value in figures.items()))
        for failure in failures:
            print(f"  FAIL: {failure}")
        if failures:
            failed += 1
        else:
            print("  PASS")

    print(f"{len(args.work) - failed} of {len(args.work)} units pass")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

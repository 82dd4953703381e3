#!/usr/bin/env python3
# Netlist split and synthesis report

import argparse
import re
import sys
from pathlib import Path

BANK = "cay_tcam_bank"
PATH_LINE = re.compile(
    r"^path (?P<label>.+?) \| slack (?P<slack>-?[\d.]+) \| arrival (?P<arrival>-?[\d.]+)"
    r" \| (?P<start>\S+) -> (?P<end>\S+)$")
POINT = re.compile(r"^\s+(?P<numbers>[-\d.\s]+?)\s+[\^v] (?P<pin>\S+)")
# A net with this many loads or this load in fF is left to buffering after
# placement
FANOUT_LOADS = 32
FANOUT_CAP = 40.0
NO_PATH = re.compile(r"^path (?P<label>.+?) \| (no path|no cells matched)$")
FANOUT_LINE = re.compile(
    r"^fanout (?P<group>\S+) \| nets (?P<nets>\d+) \| loads (?P<loads>\d+)"
    r" \| slack (?P<slack>-?[\d.]+|none) \| (?P<net>\S+)$")
FANOUT_HEADER = re.compile(r"^fan-out limit (?P<limit>\d+), (?P<groups>\d+) groups$")
GATE_ARCS = re.compile(r"^clock gate arcs zeroed (?P<arcs>\d+)$", re.M)
STAT_ROW = re.compile(r"^\s+(\d+)\s+(\S+)\s+(\S+)$")

# Labels each run must print, and those that may find no path
REQUIRED = {
    "cay_tcam_entry": ["group reg2reg"],
    "cay_acl": ["group reg2reg", "group in2reg", "group reg2out",
                "slot bus to tables", "slot bus to banks", "hits to bank encoders", "trie access",
                "trie data",
                "root epoch select", "counter bypass", "window read mux", "stage operand load",
                "stage bank encode", "stage cross encode"],
    BANK: ["group reg2reg", "stage compare", "stage entry write"],
    "cay_route": ["group reg2reg", "flop to flop", "engine to slot registers", "window read mux"],
}
OPTIONAL = {"group in2out", "group in2reg", "group reg2out"}
# Labels that must be printed and must find no path
EMPTY = {"cay_acl": ["group in2out", "axi past window"],
         "cay_route": ["group in2out", "axi past window"]}


def say(text):
    print(text, flush=True)


# Split the netlist into one module with everything under it, and the rest
def split(netlist, block, block_out, top_out):
    say(f"split: reading {netlist}")
    modules = {}
    order = []
    name = None
    lines = []
    for line in open(netlist):
        if name is None:
            found = re.match(r"^module\s+(\S+?)\s*\(", line)
            if found:
                name = found.group(1)
                lines = [line]
            continue
        lines.append(line)
        if line.startswith("endmodule"):
            modules[name] = "".join(lines)
            order.append(name)
            name = None
    if block not in modules:
        sys.exit(f"split: no module {block} in {netlist}")

    # Collect the modules instantiated under the bank
    children = {}
    for module, text in modules.items():
        children[module] = {cell for cell in re.findall(r"^\s+(\S+)\s+\S+\s*\(", text, re.M)
                            if cell in modules}
    under = set()
    pending = [block]
    while pending:
        module = pending.pop()
        if module not in under:
            under.add(module)
            pending.extend(children[module])
    shared = (under - {block}) & {child for module in order if module not in under
                      for child in children[module]}
    if shared:
        sys.exit(f"split: modules used inside and outside {block}: {sorted(shared)}")

    Path(block_out).write_text("".join(modules[m] for m in order if m in under))
    Path(top_out).write_text("".join(modules[m] for m in order if m not in under))
    say(f"split: {len(under)} modules to {block_out}, {len(order) - len(under)} to {top_out}")


# Read the cell table of the whole design from the Yosys report
def cells(stat):
    text = Path(stat).read_text()
    if "=== design hierarchy ===" in text:
        text = text.split("=== design hierarchy ===", 1)[1]
    counts = {}
    total = None
    area = None
    for line in text.splitlines():
        found = STAT_ROW.match(line)
        if found and found.group(3) == "cells":
            total = int(found.group(1))
        elif found and total is not None:
            counts[found.group(3)] = (int(found.group(1)), float(found.group(2)))
        found = re.search(r"Chip area for (top )?module '\\(\S+)': ([\d.]+)", line)
        if found:
            area = float(found.group(3))
    if total is None or area is None or not counts:
        return None
    flops = sum(n for cell, (n, _) in counts.items() if cell.startswith("DFF"))
    latches = sum(n for cell, (n, _) in counts.items() if cell.startswith(("DLL", "DHL")))
    macros = {cell: counts[cell] for cell in sorted(counts) if cell.startswith("fake")}
    return total, flops, latches, macros, area


def read_log(log):
    paths = []
    missing = []
    fanout = None
    for line in Path(log).read_text().splitlines():
        found = FANOUT_HEADER.match(line)
        if found:
            fanout = {"limit": int(found.group("limit")), "groups": int(found.group("groups")),
                      "items": []}
            continue
        found = FANOUT_LINE.match(line)
        if found and fanout is not None:
            item = found.groupdict()
            item["nets"] = int(item["nets"])
            item["loads"] = int(item["loads"])
            item["slack"] = None if item["slack"] == "none" else float(item["slack"])
            fanout["items"].append(item)
            continue
        found = PATH_LINE.match(line)
        if found:
            item = found.groupdict()
            for key in ("slack", "arrival"):
                item[key] = float(item[key])
            paths.append(item)
            continue
        found = NO_PATH.match(line)
        if found:
            missing.append(found.group("label"))
    return paths, missing, fanout, "== end" in Path(log).read_text()


# Split the arrival of each detailed path into the delay of cells that drive
# a high fan-out net and the rest, which is the logic delay
def fanout_split(detail):
    result = {}
    label = None
    fanout = 0.0
    for line in Path(detail).read_text().splitlines():
        if line.startswith("== "):
            label = line[3:]
            fanout = 0.0
            continue
        if label is None or label in result:
            continue
        found = POINT.match(line)
        if found:
            numbers = found.group("numbers").split()
            if len(numbers) == 5 and (int(float(numbers[0])) >= FANOUT_LOADS
                                      or float(numbers[1]) >= FANOUT_CAP):
                fanout += float(numbers[3])
            continue
        found = re.match(r"^\s+(-?[\d.]+)\s+data arrival time", line)
        if found:
            result[label] = (float(found.group(1)), fanout)
    return result


def report(stat, logs):
    problems = []

    say("== cells")
    table = cells(stat)
    if table is None:
        problems.append(f"cell table not found in {stat}")
    else:
        total, flops, latches, macros, area = table
        say(f"cells {total}")
        say(f"flops {flops}")
        say(f"clock gates {latches} (latches, all in cay_clock_gate)")
        for cell, (count, cell_area) in macros.items():
            say(f"macro {cell} {count} ({cell_area:.0f} um2)")
        say(f"area {area:.0f} um2, of which macros "
            f"{sum(a for _, a in macros.values()):.0f} um2")

    runs = {}
    fanouts = {}
    for log in logs:
        text = Path(log).read_text()
        found = re.search(r"^== (\S+)$", text, re.M)
        if not found:
            problems.append(f"{log}: no run header")
            continue
        top = found.group(1)
        paths, missing, fanout, ended = read_log(log)
        if fanout is None:
            problems.append(f"{top}: no fan-out list")
        elif len(fanout["items"]) != fanout["groups"]:
            problems.append(f"{top}: fan-out list has {len(fanout['items'])} of "
                            f"{fanout['groups']} groups")
        else:
            fanouts[top] = fanout
        found = re.search(r"^detail (\S+)$", text, re.M)
        split_delays = fanout_split(found.group(1)) if found and Path(found.group(1)).exists() else {}
        for item in paths:
            if item["label"] in split_delays:
                item["fanout"] = split_delays[item["label"]][1]
            elif item["label"] != "reg2reg":
                problems.append(f"{top}: no detail for {item['label']}")
        if not ended:
            problems.append(f"{log}: run did not finish")
        if top == BANK and len(logs) > 1:
            found = GATE_ARCS.search(text)
            if not found or int(found.group("arcs")) == 0:
                problems.append(f"{top}: no clock gate found for the timing model")
        labels = {item["label"] for item in paths}
        for label in EMPTY.get(top, []):
            if label in labels:
                problems.append(f"{top}: {label} has a path")
            elif label not in missing:
                problems.append(f"{top}: {label} not checked")
        for label in REQUIRED.get(top, []):
            if label not in labels and not (label in OPTIONAL and label in missing):
                problems.append(f"{top}: {label} missing")
        runs[top] = paths

    # Worst slack per group, the bank's own groups inside reg2reg
    say("== worst slack per group")
    for group in ("reg2reg", "in2reg", "reg2out", "in2out"):
        items = [item for top, paths in runs.items() for item in paths
                 if item["label"] == f"group {group}" and (top == "cay_acl" or group == "reg2reg"
                                                            or len(runs) == 1)]
        if not items:
            say(f"{group:8} no path")
            continue
        worst = min(items, key=lambda item: item["slack"])
        say(f"{group:8} {worst['slack']:8.1f} ps  {worst['start']} -> {worst['end']}")
        if worst["slack"] < 0:
            problems.append(f"negative slack in {group}")

    say("== ten worst reg2reg paths")
    items = sorted((item for paths in runs.values() for item in paths if item["label"] == "reg2reg"),
                   key=lambda item: item["slack"])[:10]
    if not items:
        problems.append("no reg2reg path")
    for item in items:
        say(f"{item['slack']:8.1f} ps  arrival {item['arrival']:7.1f}  {item['start']} -> "
            f"{item['end']}")

    say(f"== worst paths, named paths and bank stages (fan-out: cells driving {FANOUT_LOADS} or "
        f"more loads or {FANOUT_CAP:.0f} fF)")
    for top, paths in runs.items():
        for item in paths:
            if "fanout" not in item:
                continue
            say(f"{item['label']:22} slack {item['slack']:7.1f}  arrival {item['arrival']:7.1f}  "
                f"fan-out {item['fanout']:7.1f}  logic {item['arrival'] - item['fanout']:7.1f}  "
                f"{item['start']} -> {item['end']}")

    for top, fanout in fanouts.items():
        say(f"== {top}: nets over {fanout['limit']} loads, by group (worst path through the "
            f"largest net)")
        for item in sorted(fanout["items"], key=lambda item: (item["slack"] is None,
                                                              item["slack"] or 0.0)):
            slack = "no path" if item["slack"] is None else f"{item['slack']:8.1f} ps"
            say(f"{slack:>11}  {item['loads']:6} loads  {item['nets']:5} nets  {item['group']}")

    for problem in problems:
        say(f"FAILED: {problem}")
    if problems:
        sys.exit(1)
    say("timing met, report complete")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    split_args = commands.add_parser("split")
    split_args.add_argument("netlist")
    split_args.add_argument("block")
    split_args.add_argument("block_netlist")
    split_args.add_argument("top")
    report_args = commands.add_parser("report")
    report_args.add_argument("stat")
    report_args.add_argument("logs", nargs="+")
    args = parser.parse_args()
    if args.command == "split":
        split(args.netlist, args.block, args.block_netlist, args.top)
    else:
        report(args.stat, args.logs)


if __name__ == "__main__":
    main()

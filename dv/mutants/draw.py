#!/usr/bin/env python3
# Mutant line draw

import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLES = {
    "acl": ROOT / "dv" / "mutants" / "mutants.tsv",
    "route": ROOT / "dv" / "mutants" / "route_mutants.tsv",
}
PREFIXES = {"acl": "M", "route": "R"}
HEADER = "id\tunit\tfile\tline\tclass\told\tnew\ttest\n"

# Units, their files and the test that must catch their faults
BLOCK_UNITS = {}
BLOCK_UNITS["acl"] = {
    "frontend": (["cay_key_frontend.sv", "cay_port_range.sv"], "frontend_unit"),
    "trie": (["cay_label_trie.sv", "cay_trie_stage.sv", "cay_trie_decode.sv", "cay_trie_rank.sv",
              "cay_trie_root.sv", "cay_trie_result.sv"], "trie_unit"),
    "match": (["cay_tcam_array.sv", "cay_tcam_bank.sv", "cay_tcam_entry.sv", "cay_resolve.sv",
               "cay_priority_encoder.sv", "cay_counters.sv"], "match_unit"),
    "engine": (["cay_update_engine.sv"], "engine_unit"),
    "window": (["cay_reg_window.sv"], "acl_reg_access"),
}
# A route row names several tests joined by "+", and any of them may catch it
BLOCK_UNITS["route"] = {
    "frontend": (["cay_route_frontend.sv"],
                 "route_basic+route_throughput+route_parity_errors+route_reset_traffic"),
    "level": (["cay_route_level.sv", "cay_route_slot_reg.sv", "cay_route_match.sv"],
              "route_basic+route_churn_small+route_parity_errors+route_readback"),
    "result": (["cay_route_result.sv"], "route_basic+route_throughput+route_parity_errors"),
    "engine": (["cay_route_engine.sv", "cay_route_form_check.sv"],
               "route_cmd_errors+route_form_errors+route_readback+route_overflow_mid_data"),
    "window": (["cay_route_window.sv"],
               "route_axi_random+route_cmd_errors+route_parity_clear_race+route_readback+route_reset_traffic"),
}

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r">=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"\+ 1\b", "+ 2"),
    (r"- 1\b", "- 2"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r"(?<![&|])&(?![&|])", "|"),
    (r"(?<![&|])\|(?![&|])", "&"),
    (r"\^", "|"),
]

CONTROL = re.compile(r"valid|ready|slot|state|count|credit|epoch|halt|flush|busy|drain|retire|"
                     r"grant|req|full|empty|ptr|fire|accept|init|enable|_en\b|\bce\b|\bwe\b|done|hold")
# Assertion bodies, loop bounds and lint sinks carry no design behaviour
NOISE = re.compile(r"CAY_|\$past|\|->|\|=>|genvar|\bfor \(|unused")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|parameter|localparam|input|output|logic|"
                  r"typedef|function|endfunction|end|begin|case|endcase|default|generate|"
                  r"endgenerate|assert|cover|\)|\()")


# Pick the first operator that applies to a line
def mutate(text):
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, text)
        if match:
            return text[:match.start()] + replacement + text[match.end():]
    return None


# List the lines a fault can be put on
def candidates(units):
    rows = []
    for unit, (files, test) in units.items():
        for name in files:
            path = ROOT / "rtl" / name
            if not path.is_file():
                continue
            for number, text in enumerate(path.read_text().splitlines(), 1):
                code = text.split("//")[0].rstrip()
                if not code.strip() or SKIP.match(code) or NOISE.search(code):
                    continue
                new = mutate(code)
                if new is None or new == code:
                    continue
                kind = "control" if CONTROL.search(code) else "data"
                rows.append((unit, f"rtl/{name}", number, kind, code.strip(), new.strip(), test))
    return rows


# Draw lines with shuf from a fixed random source
def shuffle(lines, count, seed):
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"], capture_output=True).stdout
    seed_file = ROOT / "build" / "mutants" / "seed.bin"
    seed_file.parent.mkdir(parents=True, exist_ok=True)
    seed_file.write_bytes(source)
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_file}"],
                            input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser(description="Draw RTL lines for mutants and add them to the table")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="cayuga")
    parser.add_argument("--block", choices=sorted(TABLES), default="acl")
    args = parser.parse_args()
    table_path = TABLES[args.block]
    prefix = PREFIXES[args.block]

    existing = table_path.read_text().splitlines()[1:] if table_path.exists() else []
    taken = {(row.split("\t")[2], row.split("\t")[5]) for row in existing}
    rows = [row for row in candidates(BLOCK_UNITS[args.block]) if (row[1], row[4]) not in taken]
    keyed = {f"{index:05d}": row for index, row in enumerate(rows)}
    control = [key for key, row in keyed.items() if row[3] == "control"]
    data = [key for key, row in keyed.items() if row[3] == "data"]
    half = args.count // 2
    picked = shuffle(control, half, args.seed) + shuffle(data, args.count - half, args.seed)

    # Number new rows after the highest id, because a row that left keeps its id retired
    next_id = max((int(row.split("\t")[0][1:]) for row in existing), default=0) + 1
    with table_path.open("a" if existing else "w") as table:
        if not existing:
            table.write(HEADER)
        for key in sorted(picked, key=lambda item: (keyed[item][1], keyed[item][2])):
            unit, name, number, kind, old, new, test = keyed[key]
            table.write(f"{prefix}{next_id:02d}\t{unit}\t{name}\t{number}\t{kind}\t{old}\t{new}\t{test}\n")
            print(f"{prefix}{next_id:02d} {unit:8s} {name}:{number} [{kind}] {old}  ->  {new}")
            next_id += 1
    print(f"{len(picked)} rows added to {table_path.relative_to(ROOT)}")


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# ============================================================================
# split_cells.py
# Netlist copy with each cell type split into smaller groups
# ============================================================================

# Verilator 5.052 decides module inlining by walking, for every instance of
# a cell, the list of all instances of its type, so the inline stage grows
# with the square of the instances of each type. Each type of more than
# GROUP instances is given renamed copies of its model, GROUP instances each.

import argparse
import re
import sys

GROUP = 2000
INSTANCE = re.compile(r"^(\s+)([A-Za-z_][A-Za-z0-9_]*)(\s+)(\\\S+ |[A-Za-z_][A-Za-z0-9_$]*)(\s*\()$")
MODULE = re.compile(r"^\s*module\s+([A-Za-z_][A-Za-z0-9_]*)\b")
TIMESCALE = re.compile(r"^\s*`timescale\b.*$")


def read_models(paths):
    models = {}
    for path in paths:
        timescale, name, lines = None, None, []
        with open(path) as handle:
            for line in handle:
                if name is None:
                    if TIMESCALE.match(line):
                        timescale = line.strip()
                    match = MODULE.match(line)
                    if match:
                        name, lines = match.group(1), [line]
                    continue
                lines.append(line)
                if line.strip().startswith("endmodule"):
                    models[name] = (timescale, "".join(lines))
                    name = None
    return models


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--models", required=True, nargs="+")
    parser.add_argument("--out-netlist", required=True)
    parser.add_argument("--out-models", required=True)
    parser.add_argument("--group", type=int, default=GROUP)
    args = parser.parse_args()

    models = read_models(args.models)

    # Instances per type
    counts = {}
    with open(args.netlist) as handle:
        for line in handle:
            match = INSTANCE.match(line)
            if match and match.group(2) in models:
                counts[match.group(2)] = counts.get(match.group(2), 0) + 1
    split = {name for name, count in counts.items() if count > args.group}

    # Netlist copy
    seen = {}
    with open(args.netlist) as handle, open(args.out_netlist, "w") as out:
        for line in handle:
            match = INSTANCE.match(line)
            if match and match.group(2) in split:
                name = match.group(2)
                group = seen.get(name, 0) // args.group
                seen[name] = seen.get(name, 0) + 1
                line = f"{match.group(1)}{name}__g{group}{match.group(3)}{match.group(4)}{match.group(5)}\n"
            out.write(line)

    # Renamed model copies
    copies = 0
    with open(args.out_models, "w") as out:
        for name in sorted(split):
            timescale, text = models[name]
            for group in range((counts[name] + args.group - 1) // args.group):
                if timescale:
                    out.write(timescale + "\n")
                out.write(MODULE.sub(lambda m: m.group(0).replace(name, f"{name}__g{group}"), text, count=1))
                out.write("\n")
                copies += 1

    total = sum(counts.values())
    print(f"split_cells: {total} cells of {len(counts)} types, {len(split)} types split into {copies} copies")
    if total == 0:
        sys.exit("split_cells: no cell instances found in the netlist")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
# ============================================================================
# split_netlist.py
# Splits the linked netlist into one file per unit
# ============================================================================

import argparse
import hashlib
import os
import re
import sys

MODULE = re.compile(r"^\s*module\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)")
ENDMODULE = re.compile(r"^\s*endmodule\b")
INSTANCE = re.compile(r"^\s*(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*\(")


def fail(message):
    print(f"split_netlist: {message}", file=sys.stderr)
    sys.exit(1)


# ----------------------------------------------------------------------------
# Modules and their lines
# ----------------------------------------------------------------------------

# A chunk runs from the line after the previous endmodule to its own
# endmodule, so comments and attributes stay with the module they precede
def read_chunks(path):
    chunks = []
    lines = []
    name = None
    with open(path, "rb") as netlist:
        for raw in netlist:
            lines.append(raw)
            text = raw.decode("utf-8", "replace")
            if name is None:
                match = MODULE.match(text)
                if match:
                    name = match.group(1)
            elif ENDMODULE.match(text):
                chunks.append((name, lines))
                lines = []
                name = None
    if name is not None:
        fail(f"module {name} has no endmodule")
    return chunks, lines


def children(chunk_lines, names):
    found = set()
    for raw in chunk_lines:
        match = INSTANCE.match(raw.decode("utf-8", "replace"))
        if match and match.group(1) in names:
            found.add(match.group(1))
    return found


# ----------------------------------------------------------------------------
# Split
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--outdir", required=True)
    args = parser.parse_args()

    chunks, tail = read_chunks(args.netlist)
    names = [name for name, _ in chunks]
    if len(set(names)) != len(names):
        fail("a module is defined twice")
    if args.top not in names:
        fail(f"no module {args.top}")
    body = dict(chunks)

    # Every module below the top belongs to the unit instance above it
    unit_of = {}
    for unit in sorted(children(body[args.top], set(names))):
        stack = [unit]
        while stack:
            name = stack.pop()
            if name in unit_of and unit_of[name] != unit:
                fail(f"{name} is used by {unit_of[name]} and {unit}")
            unit_of[name] = unit
            stack.extend(children(body[name], set(names)) - {name})

    unused = [name for name in names if name != args.top and name not in unit_of]
    if unused:
        fail(f"modules not below {args.top}: {' '.join(unused)}")

    # Each unit and its modules must be contiguous, so that the files laid
    # end to end in order give back the netlist byte for byte
    order = []
    for name in names:
        group = args.top if name == args.top else unit_of[name]
        if not order or order[-1][0] != group:
            if any(group == seen for seen, _ in order):
                fail(f"modules of {group} are not contiguous")
            order.append((group, []))
        order[-1][1].extend(body[name])
    order[-1][1].extend(tail)

    os.makedirs(args.outdir, exist_ok=True)
    joined = hashlib.sha256()
    for group, lines in order:
        data = b"".join(lines)
        joined.update(data)
        with open(os.path.join(args.outdir, f"{group}.v"), "wb") as out:
            out.write(data)

    original = hashlib.sha256()
    with open(args.netlist, "rb") as netlist:
        for block in iter(lambda: netlist.read(1 << 20), b""):
            original.update(block)
    if joined.digest() != original.digest():
        fail("the split files do not add up to the netlist")

    with open(os.path.join(args.outdir, "units.txt"), "w") as out:
        out.write("\n".join(group for group, _ in order if group != args.top) + "\n")
    for group, lines in order:
        count = sum(1 for name in names if (args.top if name == args.top else unit_of[name]) == group)
        print(f"split_netlist: {group}.v  {count} modules  {len(lines)} lines")


if __name__ == "__main__":
    main()

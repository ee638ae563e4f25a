#!/usr/bin/env python3
# ============================================================================
# hier_ports.py
# Match unit netlist ports against the glue's boxes
# ============================================================================
"""Usage: hier_ports.py "UNIT..." GLUE_BOXES UNIT_NETLIST...

GLUE_BOXES holds the black boxes the glue was synthesized against, library
cells included. Every named unit must be a box there and be defined by
exactly one unit netlist with the same ports, in direction and width. Exits
non-zero on any difference.
"""

import re
import sys

MODULE = re.compile(r"^\s*module\s+(\\\S+|\w+)")
PORT = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;")
END = re.compile(r"^\s*endmodule\b")


def read_ports(path):
    modules = {}
    current = None
    with open(path, encoding="utf-8", errors="replace") as netlist:
        for line in netlist:
            if current is None:
                match = MODULE.match(line)
                if match:
                    current = match.group(1).lstrip("\\")
                    if current in modules:
                        sys.exit(f"hier_ports: {current} is defined twice in {path}")
                    modules[current] = {}
                continue
            if END.match(line):
                current = None
                continue
            match = PORT.match(line)
            if match:
                direction, high, low, name = match.groups()
                width = abs(int(high) - int(low)) + 1 if high is not None else 1
                modules[current][name.lstrip("\\")] = (direction, width)
    return modules


def main():
    if len(sys.argv) < 4:
        sys.exit(__doc__)

    units = sorted(sys.argv[1].split())
    boxes = read_ports(sys.argv[2])
    defined = {}
    for path in sys.argv[3:]:
        for module, ports in read_ports(path).items():
            if module in defined:
                sys.exit(f"hier_ports: {module} is defined in {defined[module][0]} and {path}")
            defined[module] = (path, ports)

    errors = 0
    if not units:
        sys.exit("hier_ports: no unit named")

    for unit in units:
        if unit not in boxes:
            print(f"hier_ports: the glue has no box {unit}")
            errors += 1
            continue
        if unit not in defined:
            print(f"hier_ports: no netlist defines {unit}")
            errors += 1
            continue
        wanted = boxes[unit]
        found = defined[unit][1]
        for name in sorted(set(wanted) | set(found)):
            if wanted.get(name) != found.get(name):
                print(f"hier_ports: {unit}.{name} is {wanted.get(name)} in the glue "
                      f"and {found.get(name)} in the netlist")
                errors += 1
        if not wanted:
            print(f"hier_ports: {unit} has no ports in the glue")
            errors += 1

    ports = sum(len(boxes.get(unit, {})) for unit in units)
    print(f"hier_ports: {len(units)} units, {ports} ports, {errors} differences")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())

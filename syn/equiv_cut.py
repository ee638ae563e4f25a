#!/usr/bin/env python3
# ============================================================================
# equiv_cut.py
# Pairs and cuts the flip-flops of both sides
# ============================================================================

import argparse
import re
import sys

CELL = re.compile(r"^\s*cell \$_DFF_P_ (\S+)$")
FLOP = re.compile(r"^\s*cell \$_DFF_P(?:N[01])?_ (\S+)$")
CONNECT = re.compile(r"^\s*connect \\([A-Z]+) (.+)$")
PORT = re.compile(r"^\s*wire .*\b(?:input|output|inout) (\d+) ")
FF_TYPE = re.compile(r"\$_[A-Z]+_[A-Z0-9]+_$")
LIBERTY_FF = re.compile(r"\.\$auto\$liberty\.cc:\d+:create_ff\$\d+$")


def register_name(cell):
    """Name of the register a flip-flop cell holds, or None if unnamed."""
    if cell.startswith("$flatten\\"):
        cell = cell[len("$flatten\\"):]
        if not LIBERTY_FF.search(cell):
            return None
        cell = LIBERTY_FF.sub("", cell)
    elif cell.startswith("\\"):
        cell = cell[1:]
    else:
        return None
    if not FF_TYPE.search(cell):
        return None
    return FF_TYPE.sub("", cell.replace("\\", ""))


def parse_signal(text, pos, widths):
    """Bits of the signal at text[pos:], least significant first, and the end."""
    while text[pos] == " ":
        pos += 1
    if text[pos] == "{":
        parts = []
        pos += 1
        while True:
            while text[pos] == " ":
                pos += 1
            if text[pos] == "}":
                pos += 1
                break
            bits, pos = parse_signal(text, pos, widths)
            parts.append(bits)
        return [bit for part in reversed(parts) for bit in part], pos
    end = text.find(" ", pos)
    end = len(text) if end < 0 else end
    token = text[pos:end]
    if token[0].isdigit():
        return [None] * int(token.split("'")[0]), end
    pos = end
    lsb, msb = 0, widths.get(token, 1) - 1
    if text.startswith(" [", pos):
        close = text.index("]", pos)
        index = text[pos + 2:close].split(":")
        msb, lsb = int(index[0]), int(index[-1])
        pos = close + 1
    return [(token, bit) for bit in range(lsb, msb + 1)], pos


def bit_name(bit, widths):
    wire, index = bit
    if not wire.startswith("\\") or "$" in wire:
        return None
    return wire[1:] if widths.get(wire, 1) == 1 else f"{wire[1:]}[{index}]"


def flip_flops(path):
    """Map of each flip-flop cell to its register name and the names of its output."""
    widths = {}
    parent = {}

    def root(bit):
        while parent.get(bit, bit) != bit:
            parent[bit] = parent.get(parent[bit], parent[bit])
            bit = parent[bit]
        return bit

    cells = {}
    cell = None
    in_cell = False
    with open(path) as text:
        for line in text:
            line = line.rstrip("\n")
            words = line.split()
            if not words:
                continue
            if words[0] == "wire":
                widths[words[-1]] = int(words[2]) if words[1] == "width" else 1
            elif words[0] == "cell":
                match = FLOP.match(line)
                cell = match.group(1) if match else None
                in_cell = True
            elif words[0] == "end":
                cell = None
                in_cell = False
            elif words[0] == "connect" and cell is not None:
                pin = CONNECT.match(line)
                if pin.group(1) == "Q":
                    cells[cell] = parse_signal(pin.group(2), 0, widths)[0][0]
            elif words[0] == "connect" and not in_cell:
                left, pos = parse_signal(line, len("  connect "), widths)
                right, _ = parse_signal(line, pos, widths)
                for one, other in zip(left, right):
                    if one is not None and other is not None:
                        parent.setdefault(one, one)
                        parent.setdefault(other, other)
                        parent[root(one)] = root(other)

    aliases = {}
    for bit in list(parent) + list(cells.values()):
        name = bit_name(bit, widths)
        if name is not None:
            aliases.setdefault(root(bit), set()).add(name)
    return {cell: (register_name(cell), aliases.get(root(bit), set())) for cell, bit in cells.items()}


def match(rtl, gate):
    """Pairs of flip-flops that share a name and no other flip-flop."""
    names = {}
    for side, flops in (("rtl", rtl), ("gate", gate)):
        for cell, (register, aliases) in flops.items():
            for name in aliases | ({register} if register else set()):
                names.setdefault(name, {"rtl": set(), "gate": set()})[side].add(cell)
    partners = {"rtl": {}, "gate": {}}
    for sides in names.values():
        for cell in sides["rtl"]:
            partners["rtl"].setdefault(cell, set()).update(sides["gate"])
        for cell in sides["gate"]:
            partners["gate"].setdefault(cell, set()).update(sides["rtl"])
    pairs = {}
    for cell, others in partners["gate"].items():
        if len(others) == 1:
            other = next(iter(others))
            if partners["rtl"][other] == {cell}:
                pairs[other] = cell
    return pairs


def cut(path, out, cells):
    """Replace each listed flip-flop by an input (state) and an output (next state).

    The new ports are declared first and in name order, which is the order
    in which the AIGER writer lists them, so both sides list them alike.
    """
    lines = open(path).read().split("\n")
    last_port = max(int(match.group(1)) for match in map(PORT.match, lines) if match)
    ports = []
    for rank, name in enumerate(sorted(cells.values())):
        ports.append(f"  wire input {last_port + 1 + 2 * rank} \\ff_state.{name}")
        ports.append(f"  wire output {last_port + 2 + 2 * rank} \\ff_next.{name}")
    result = []
    done = 0
    index = 0
    while index < len(lines):
        line = lines[index]
        if line.startswith("module "):
            result.append(line)
            result.extend(ports)
            index += 1
            continue
        match = CELL.match(line)
        if match and match.group(1) in cells:
            name = cells[match.group(1)]
            pins = {}
            index += 1
            while lines[index].strip() != "end":
                pin = CONNECT.match(lines[index])
                pins[pin.group(1)] = pin.group(2)
                index += 1
            index += 1
            while result and result[-1].lstrip().startswith("attribute "):
                result.pop()
            result.append(f"  connect {pins['Q']} \\ff_state.{name}")
            result.append(f"  connect \\ff_next.{name} {pins['D']}")
            done += 1
            continue
        result.append(line)
        index += 1
    if done != len(cells):
        sys.exit(f"equiv_cut: {len(cells) - done} flip-flops of {path} not found")
    with open(out, "w") as text:
        text.write("\n".join(result))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", required=True)
    parser.add_argument("--gate", required=True)
    parser.add_argument("--rtl-names", required=True)
    parser.add_argument("--gate-names", required=True)
    parser.add_argument("--out-rtl", required=True)
    parser.add_argument("--out-gate", required=True)
    parser.add_argument("--report", required=True)
    args = parser.parse_args()

    rtl = flip_flops(args.rtl_names)
    gate = flip_flops(args.gate_names)
    pairs = match(rtl, gate)
    if not pairs:
        sys.exit("equiv_cut: no flip-flop is common to both sides")

    # Each pair is named after the netlist's register, or its own cell
    names = {rtl_cell: gate[gate_cell][0] or gate_cell.lstrip("\\$")
             for rtl_cell, gate_cell in pairs.items()}
    if len(set(names.values())) != len(pairs):
        sys.exit("equiv_cut: two pairs of flip-flops share a name")

    cut(args.rtl, args.out_rtl, names)
    cut(args.gate, args.out_gate, {pairs[cell]: name for cell, name in names.items()})

    rtl_only = sorted(rtl[cell][0] or cell for cell in set(rtl) - set(pairs))
    gate_only = sorted(gate[cell][0] or cell for cell in set(gate) - set(pairs.values()))
    with open(args.report, "w") as report:
        report.write(f"cut {len(pairs)}\n")
        report.writelines(f"rtl_only {name}\n" for name in rtl_only)
        report.writelines(f"gate_only {name}\n" for name in gate_only)
    print(f"equiv_cut: {len(pairs)} flip-flops cut, {len(rtl_only)} only in the RTL, "
          f"{len(gate_only)} only in the netlist")


if __name__ == "__main__":
    main()

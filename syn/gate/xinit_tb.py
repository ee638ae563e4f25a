#!/usr/bin/env python3
# ============================================================================
# xinit_tb.py
# Reset-from-unknown testbench for a unit netlist
# ============================================================================

import argparse
import os
import re
import subprocess
import sys

IDENT = r"(?:\\\S+|[A-Za-z_][A-Za-z0-9_$]*)"
FLOP_CELL = re.compile(r"^(DFF|SDF|ASYNC_DFF)")
LATCH_CELL = re.compile(r"^(DHL|DLL|ICG)")
RESETS = ("rst_ni", "axi_rst_ni")


def fail(message):
    print(f"xinit_tb: {message}", file=sys.stderr)
    sys.exit(1)


def vname(name):
    return name + " " if name.startswith("\\") else name


# ----------------------------------------------------------------------------
# Netlist
# ----------------------------------------------------------------------------

def read_netlist(paths, cell_files):
    cell_pins = {}
    for path in cell_files:
        module = None
        with open(path) as handle:
            for line in handle:
                match = re.match(r"\s*module\s+(\w+)\s*\(([^)]*)\)", line)
                if match:
                    module = match.group(1)
                    cell_pins[module] = [p.strip() for p in match.group(2).split(",")]
    modules = {}
    module = None
    instance = re.compile(rf"^\s*({IDENT})\s+({IDENT})\s*\($")
    port = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+);")
    for path in paths:
        with open(path) as handle:
            for line in handle:
                if module is None:
                    match = re.match(rf"\s*module\s+({IDENT})", line)
                    if match:
                        module = {"ports": [], "cells": []}
                        modules[match.group(1)] = module
                    continue
                if line.startswith("endmodule"):
                    module = None
                    continue
                match = port.match(line)
                if match:
                    width = int(match.group(2)) - int(match.group(3)) + 1 if match.group(2) else 1
                    module["ports"].append((match.group(1), match.group(4), width))
                    continue
                match = instance.match(line)
                if match and match.group(1) not in ("module", "assign"):
                    module["cells"].append((match.group(1), match.group(2)))
    return modules, cell_pins


# Hierarchical paths of every flop below the top, with its output pin
def flops(modules, cell_pins, top, prefix="u_dut"):
    found, latches = [], []
    for cell, name in modules[top]["cells"]:
        path = f"{prefix}.{vname(name)}"
        if cell in modules:
            below, below_latches = flops(modules, cell_pins, cell, path)
            found += below
            latches += below_latches
        elif FLOP_CELL.match(cell):
            pins = cell_pins.get(cell)
            if pins is None:
                fail(f"no model of {cell}")
            output = "QN" if "QN" in pins else "Q"
            found.append(f"{path}.{output}")
        elif LATCH_CELL.match(cell):
            latches.append(path)
    return found, latches


# ----------------------------------------------------------------------------
# Struct fields
# ----------------------------------------------------------------------------

# Field positions are read from the RTL packages by a short Verilator run, so
# that the bench follows the packages without hand-kept offsets
def field_layout(fields, packages, workdir):
    if not fields:
        return {}
    os.makedirs(workdir, exist_ok=True)
    names = []
    for path in packages:
        with open(path) as handle:
            match = re.search(r"^\s*package\s+(\w+)", handle.read(), re.M)
            if match:
                names.append(match.group(1))
    lines = ["module gate_layout;"]
    lines += [f"  import {name}::*;" for name in names]
    lines.append("  initial begin")
    for index, (kind, field) in enumerate(fields):
        lines += [
            "    begin",
            f"      automatic {kind} value = '0;",
            "      automatic int lsb = -1;",
            f"      value.{field} = '1;",
            "      for (int k = $bits(value) - 1; k >= 0; k--) if (value[k]) lsb = k;",
            f'      $display("LAYOUT {index} %0d %0d %0d", $bits({kind}), lsb, $countones(value));',
            "    end",
        ]
    lines += ["    $finish;", "  end", "endmodule"]
    source = os.path.join(workdir, "gate_layout.sv")
    with open(source, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    log = os.path.join(workdir, "layout.log")
    command = ["verilator", "--binary", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "--top-module", "gate_layout", "--Mdir", os.path.join(workdir, "layout"),
               "-o", "Vgate_layout"] + packages + [source]
    with open(log, "w") as handle:
        if subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT).returncode:
            fail(f"layout build failed, see {log}")
    result = subprocess.run([os.path.join(workdir, "layout", "Vgate_layout")],
                            capture_output=True, text=True)
    layout = {}
    for line in result.stdout.splitlines():
        words = line.split()
        if len(words) == 5 and words[0] == "LAYOUT":
            index, bits, lsb, width = map(int, words[1:])
            layout[fields[index]] = (bits, lsb, width)
    for field in fields:
        if field not in layout or layout[field][1] < 0:
            fail(f"no layout for {field[0]}.{field[1]}")
    return layout


# Every control output bit as (port, lsb, width); a field of a struct array
# port repeats once per element
def control_slices(specs, ports, layout):
    slices = []
    for spec in specs:
        port, _, field = spec.partition(":")
        if port not in ports or ports[port][0] != "output":
            fail(f"{port} is not an output of the netlist")
        width = ports[port][1]
        if not field:
            slices.append((port, 0, width))
            continue
        kind, _, name = field.partition(".")
        bits, lsb, field_width = layout[(kind, name)]
        if width % bits:
            fail(f"{port} is {width} bits, not a multiple of {kind} ({bits} bits)")
        for element in range(width // bits):
            slices.append((port, element * bits + lsb, field_width))
    return slices


def ras_registers(header):
    values = {}
    with open(header) as handle:
        for line in handle:
            match = re.match(r"#define\s+(NCV_RAS_\w+)\s+(0x[0-9a-fA-F]+|\d+)u\b", line)
            if match:
                values[match.group(1)] = int(match.group(2), 0)
    registers = [("ID", values["NCV_RAS_ID_OFFSET"], values["NCV_RAS_ID_VALUE"]),
                 ("IRQ_ENABLE", values["NCV_RAS_IRQ_ENABLE_OFFSET"], 0),
                 ("IRQ_STATUS", values["NCV_RAS_IRQ_STATUS_OFFSET"], 0),
                 ("WDOG_LIMIT", values["NCV_RAS_WDOG_LIMIT_OFFSET"], values["NCV_RAS_WDOG_LIMIT_RESET"]),
                 ("QUARANTINED", values["NCV_RAS_QUARANTINED_OFFSET"], 0),
                 ("LOG_STATUS", values["NCV_RAS_LOG_STATUS_OFFSET"], 0),
                 ("LOG_LOC", values["NCV_RAS_LOG_LOC_OFFSET"], 0),
                 ("LOG_ADDR_LO", values["NCV_RAS_LOG_ADDR_LO_OFFSET"], 0),
                 ("LOG_ADDR_HI", values["NCV_RAS_LOG_ADDR_HI_OFFSET"], 0)]
    for cls in range(values["NCV_RAS_NUM_CLASSES"]):
        registers.append((f"COUNT{cls}", 0x40 + 4 * cls, 0))
    return registers


# ----------------------------------------------------------------------------
# Testbench
# ----------------------------------------------------------------------------

def write_bench(out, top, ports, slices, flop_paths, apb, registers, cycles, reset_cycles):
    lines = ["`timescale 1ns / 1ps", "", "module gate_xinit_tb;", ""]
    lines.append("  localparam real HalfPeriod = 5.0;")
    lines.append("")
    lines.append("  reg clk;")
    for name, (direction, width) in ports.items():
        if name == "clk_i":
            continue
        vector = f"[{width - 1}:0] " if width > 1 else ""
        lines.append(f"  {'reg ' if direction == 'input' else 'wire'} {vector}{name};")
    connections = ",\n".join(f"    .{name}({'clk' if name == 'clk_i' else name})" for name in ports)
    lines += ["", f"  {top} u_dut (", connections, "  );", ""]
    lines += ["  initial clk = 1'b0;", "  always #(HalfPeriod) clk = ~clk;", ""]

    control = ", ".join(port if ports[port][1] == 1 else f"{port}[{lsb + width - 1}:{lsb}]"
                        for port, lsb, width in slices)
    outputs = [name for name, (direction, _) in ports.items() if direction == "output"]
    lines += [f"  localparam integer ControlBits = {sum(width for _, _, width in slices)};",
              f"  localparam integer FlopCount   = {len(flop_paths)};", "",
              f"  wire [ControlBits-1:0] control = {{{control}}};",
              f"  wire [{sum(ports[name][1] for name in outputs) - 1}:0] outputs = {{{', '.join(outputs)}}};",
              ""]

    lines += ["  integer checks = 0;", "  integer errors = 0;", "  reg     checking = 1'b0;", "",
              "  task check(input ok, input [8*64-1:0] what);", "    begin",
              "      checks = checks + 1;", "      if (!ok) begin", "        errors = errors + 1;",
              '        if (errors <= 20) $display("ERROR %0t: %0s", $time, what);', "      end",
              "    end", "  endtask", ""]

    # Control outputs are sampled just before each rising edge
    lines += ["  always @(negedge clk) begin", "    if (checking) begin",
              "      check(^control !== 1'bx, \"control output unknown after reset\");",
              "      if (^control === 1'bx && errors <= 20) begin"]
    for port, lsb, width in slices:
        select = port if ports[port][1] == 1 else f"{port}[{lsb + width - 1}:{lsb}]"
        lines.append(f"        if (^{select} === 1'bx) $display(\"  {select} is %b\", {select});")
    lines += ["      end", "    end", "  end", ""]

    lines += ["  task count_unknown(output integer unknown);", "    begin", "      unknown = 0;"]
    for path in flop_paths:
        lines.append(f"      if ({path} !== 1'b0 && {path} !== 1'b1) unknown = unknown + 1;")
    lines += ["    end", "  endtask", ""]

    inputs = [name for name, (direction, _) in ports.items()
              if direction == "input" and name != "clk_i"]
    if apb:
        req_port, req_fields, rsp_port, rsp_fields = apb
        req_width = ports[req_port][1]

        def field(fields, name, width=None):
            _, lsb, field_width = fields[name]
            return f"{lsb + (width or field_width) - 1}:{lsb}"

        lines += [
            "  task apb_read(input [11:0] addr, output [31:0] rdata, output slverr);",
            "    integer wait_cycles;",
            "    begin",
            "      @(negedge clk);",
            f"      {req_port} = {{{req_width}{{1'b0}}}};",
            f"      {req_port}[{field(req_fields, 'paddr', 12)}] = addr;",
            f"      {req_port}[{field(req_fields, 'pstrb')}] = 4'hf;",
            f"      {req_port}[{field(req_fields, 'psel')}] = 1'b1;",
            "      @(negedge clk);",
            f"      {req_port}[{field(req_fields, 'penable')}] = 1'b1;",
            "      #(HalfPeriod - 1.0);",
            "      wait_cycles = 0;",
            f"      while ({rsp_port}[{field(rsp_fields, 'pready')}] !== 1'b1 && wait_cycles < 100) begin",
            f"        check({rsp_port}[{field(rsp_fields, 'pready')}] === 1'b0, \"pready unknown\");",
            "        @(negedge clk);",
            "        #(HalfPeriod - 1.0);",
            "        wait_cycles = wait_cycles + 1;",
            "      end",
            "      check(wait_cycles < 100, \"no pready within 100 cycles\");",
            f"      rdata  = {rsp_port}[{field(rsp_fields, 'prdata')}];",
            f"      slverr = {rsp_port}[{field(rsp_fields, 'pslverr')}];",
            "      @(negedge clk);",
            f"      {req_port} = {{{req_width}{{1'b0}}}};",
            "    end",
            "  endtask",
            "",
            "  task read_expect(input [11:0] addr, input [31:0] expected, input [8*16-1:0] name);",
            "    reg [31:0] rdata;",
            "    reg        slverr;",
            "    begin",
            "      apb_read(addr, rdata, slverr);",
            "      check(slverr === 1'b0, \"pslverr on a register read\");",
            "      checks = checks + 1;",
            "      if (rdata !== expected) begin",
            "        errors = errors + 1;",
            '        $display("ERROR %0t: %0s at %h reads %h, reset value %h", $time, name, addr, rdata,'
            " expected);",
            "      end",
            "    end",
            "  endtask",
            "",
        ]

    resets = [name for name in RESETS if name in ports]
    lines += ["  integer unknown_outputs;", "  integer unknown_start;", "  integer unknown_before;", "  integer unknown_after;",
              "  integer cycle;", "", "  initial begin"]
    for name in inputs:
        value = "1'b1" if name in resets else f"{ports[name][1]}'b0"
        lines.append(f"    {name} = {value};")
    lines += [
        "",
        "    // Clocked without reset",
        "    #1;",
        "    count_unknown(unknown_start);",
        '    $display("flops %0d, unknown at the start %0d", FlopCount, unknown_start);',
        "    check(FlopCount > 0 && unknown_start == FlopCount, \"a flop is known at the start\");",
        "    repeat (4) @(posedge clk);",
        "    @(negedge clk);",
        "    count_unknown(unknown_before);",
        '    $display("unknown after 4 cycles without reset %0d, control bits unknown %0s",',
        "             unknown_before, ^control === 1'bx ? \"yes\" : \"no\");",
        "    check(unknown_before > 0, \"no flop unknown before reset\");",
        "",
        "    // Asynchronous reset in the middle of the cycle, released on the falling edge",
        "    #(HalfPeriod / 2.0);",
    ]
    lines += [f"    {name} = 1'b0;" for name in resets]
    lines += [f"    repeat ({reset_cycles}) @(posedge clk);", "    @(negedge clk);"]
    lines += [f"    {name} = 1'b1;" for name in resets]
    lines += ["    checking = 1'b1;", "    #1;",
              "    check(^control !== 1'bx, \"control output unknown as reset is released\");", ""]
    if apb:
        lines.append("    // Register reset values")
        for name, offset, value in registers:
            lines.append(f"    read_expect(12'h{offset:03x}, 32'h{value:08x}, \"{name}\");")
        lines.append("")
    lines += [
        f"    for (cycle = 0; cycle < {cycles}; cycle = cycle + 1) @(posedge clk);",
        "    @(negedge clk);",
        "    count_unknown(unknown_after);",
        "    unknown_outputs = 0;",
        "    for (cycle = 0; cycle < $bits(outputs); cycle = cycle + 1)",
        "      if (outputs[cycle] !== 1'b0 && outputs[cycle] !== 1'b1) unknown_outputs = unknown_outputs + 1;",
        '    $display("control bits %0d, flops unknown after reset %0d, output bits unknown %0d of %0d",',
        "             ControlBits, unknown_after, unknown_outputs, $bits(outputs));",
    ]
    for name in outputs:
        width = ports[name][1]
        if width == 1:
            lines.append(f'    if ({name} !== 1\'b0 && {name} !== 1\'b1) $display("  {name} unknown");')
            continue
        lines += [
            "    unknown_outputs = 0;",
            f"    for (cycle = 0; cycle < {width}; cycle = cycle + 1)",
            f"      if ({name}[cycle] !== 1'b0 && {name}[cycle] !== 1'b1) unknown_outputs = unknown_outputs + 1;",
            f'    if (unknown_outputs > 0) $display("  {name} %0d of {width} bits unknown", unknown_outputs);',
        ]
    lines += [
        "",
        "    if (errors == 0) begin",
        '      $display("PASS %0d checks", checks);',
        "    end else begin",
        '      $display("FAIL %0d errors in %0d checks", errors, checks);',
        "    end",
        "    $finish;",
        "  end",
        "",
        "endmodule",
    ]
    with open(out, "w") as handle:
        handle.write("\n".join(lines) + "\n")


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--netlist", required=True, nargs="+")
    parser.add_argument("--cells", required=True, nargs="+")
    parser.add_argument("--packages", nargs="*", default=[])
    parser.add_argument("--control", nargs="+", required=True)
    parser.add_argument("--apb", help="request and response port, e.g. apb_req_i:apb_rsp_o")
    parser.add_argument("--apb-types", default="ncv_apb_req_t:ncv_apb_rsp_t")
    parser.add_argument("--registers")
    parser.add_argument("--cycles", type=int, default=100)
    parser.add_argument("--reset-cycles", type=int, default=3)
    parser.add_argument("--workdir", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    os.makedirs(args.workdir, exist_ok=True)
    modules, cell_pins = read_netlist(args.netlist, args.cells)
    if args.top not in modules:
        fail(f"module {args.top} not in the netlist")
    ports = {name: (direction, width) for direction, name, width in modules[args.top]["ports"]}
    if "clk_i" not in ports or not any(name in ports for name in RESETS):
        fail(f"{args.top} has no clk_i or reset port")

    fields = []
    for spec in args.control:
        _, _, field = spec.partition(":")
        if field:
            fields.append(tuple(field.split(".", 1)))
    apb = None
    if args.apb:
        req_type, rsp_type = args.apb_types.split(":")
        req_names = ["paddr", "psel", "penable", "pwrite", "pwdata", "pstrb"]
        rsp_names = ["pready", "prdata", "pslverr"]
        fields += [(req_type, name) for name in req_names] + [(rsp_type, name) for name in rsp_names]
    layout = field_layout(sorted(set(fields)), args.packages, args.workdir)

    slices = control_slices(args.control, ports, layout)
    registers = []
    if args.apb:
        req_port, rsp_port = args.apb.split(":")
        for port, kind in ((req_port, req_type), (rsp_port, rsp_type)):
            if port not in ports or ports[port][1] != layout[(kind, "psel" if kind == req_type
                                                             else "pready")][0]:
                fail(f"{port} does not match {kind}")
        apb = (req_port, {name: layout[(req_type, name)] for name in req_names},
               rsp_port, {name: layout[(rsp_type, name)] for name in rsp_names})
        registers = ras_registers(args.registers)

    flop_paths, latches = flops(modules, cell_pins, args.top)
    if latches:
        fail(f"{len(latches)} latches or clock gates, e.g. {latches[0]}")
    write_bench(args.out, args.top, ports, slices, flop_paths, apb, registers, args.cycles,
                args.reset_cycles)
    print(f"xinit_tb: {args.top}, {len(ports)} ports, {len(flop_paths)} flops, "
          f"{sum(width for _, _, width in slices)} control bits")


if __name__ == "__main__":
    main()

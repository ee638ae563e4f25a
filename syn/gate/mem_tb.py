#!/usr/bin/env python3
# ============================================================================
# mem_tb.py
# Netlist copy of the ncv_mem unit testbench
# ============================================================================

import re
import sys

source, netlist, out = sys.argv[1:4]

with open(source) as handle:
    bench = handle.read()
with open(netlist) as handle:
    cells = handle.read()

# Buffer macros keep their RTL instance path as one flat name
bench = re.sub(r"`define NCV_(STQ|LDB)_COLUMN\(bank, column\) \\\n[^\n]*\n", "", bench)
macro = r"gen_bank[\2].u_ram.gen_bank[0].gen_column[\3].gen_32x46.u_macro"
bench, macros = re.subn(r"`NCV_(STQ|LDB)_COLUMN\(([0-9]), ([0-9])\)",
                        lambda m: m.expand(r"dut.\\u_" + {"STQ": "stq", "LDB": "rdeng"}[m.group(1)]
                                           + "." + macro + " .mem"), bench)


# The watchdog epoch is a net the netlist no longer has, so it is formed
# again from the prescaler and tick flops, whose QN pins hold the inverse
def flop_bits(name):
    found = {}
    for match in re.finditer(rf"\\(u_wdog\.{name}\[(\d+)\]\S*)\s+\(", cells):
        found[int(match.group(2))] = f"dut.\\{match.group(1)} .QN"
    if not found or sorted(found) != list(range(len(found))):
        sys.exit(f"mem_tb: flops of u_wdog.{name} not found in the netlist")
    return "{" + ", ".join(found[bit] for bit in sorted(found, reverse=True)) + "}"


prescale = flop_bits("prescale_q")
ticks = flop_bits("ticks_q")
epoch = f"(~|{prescale} && (WdogLimitW'(~{ticks}) + WdogLimitW'(1) >= wdog_limit))"
bench, epochs = re.subn(r"dut\.u_wdog\.epoch_o", lambda m: epoch, bench)

left = re.findall(r"\bdut\.[a-z]\w*\.", bench)
if left:
    sys.exit(f"mem_tb: RTL paths left in the testbench: {sorted(set(left))}")

with open(out, "w") as handle:
    handle.write(bench)
print(f"mem_tb: {macros} macro paths and {epochs} watchdog epochs replaced")

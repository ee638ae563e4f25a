#!/usr/bin/env python3
# ============================================================================
# equiv.py
# Equivalence proofs of waived mutants
# ============================================================================

import argparse
import glob
import os
import re
import shutil
import subprocess
import sys
import time

import run

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))

# ----------------------------------------------------------------------------
# Yosys scripts
# ----------------------------------------------------------------------------

READ = """\
read_slang -D SYNTHESIS --top {top} {sources}
hierarchy -check -top {top}
proc
flatten
opt_clean
"""

# Gold and gate nets are paired by name, every register included, and each
# pair is proved with the registers as free cut points. Equal next state and
# outputs from any equal state give equivalence from any common start, which
# covers the checkpoint storage that has no reset.
MATCHED = """\
{gold}rename {top} gold
design -stash gold
{gate}rename {top} gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple
equiv_induct
equiv_status -assert
"""

# Every flop starts at zero and the reset is a free input, so the reachable
# states include those reached from reset. Undefined values (reads past the
# end of an array) become zero in both copies alike.
AIGER = """\
{read}async2sync
setundef -undriven -zero
opt -fast
memory_map
opt -fast
techmap
opt -fast
dffunmap
setundef -zero -init
aigmap
write_aiger -zinit -map {name}.map {name}.aig
"""


def sources(folder, copy, top):
    """Package, sub-modules and module, relative to the row folder."""
    rtl = os.path.join(copy, "rtl")
    units = sorted(os.path.relpath(path, folder)
                   for path in glob.glob(os.path.join(folder, rtl, f"{top}_*.sv")))
    return " ".join([os.path.join(rtl, "ncv_pkg.sv")] + units + [os.path.join(rtl, f"{top}.sv")])


def tool(command, folder, log_name, limit):
    """Returns (exit code or None on time-out, log text, seconds)."""
    start = time.time()
    log_path = os.path.join(folder, log_name)
    with open(log_path, "w", encoding="utf-8") as log:
        try:
            code = subprocess.run(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=limit, env=dict(os.environ, TMPDIR="/tmp")).returncode
        except subprocess.TimeoutExpired:
            code = None
        except FileNotFoundError:
            log.write(f"{command[0]}: not found\n")
            code = 127
    with open(log_path, encoding="utf-8", errors="replace") as log:
        return code, log.read(), time.time() - start


# ----------------------------------------------------------------------------
# Engines
# ----------------------------------------------------------------------------

def matched_state(folder, top, gate, limit):
    """Returns (verdict, detail, seconds). Verdict is equal, differ or error."""
    script = MATCHED.format(top=top, gold=READ.format(top=top, sources=sources(folder, "gold", top)),
                            gate=READ.format(top=top, sources=sources(folder, gate, top)))
    name = f"matched_{gate}"
    with open(os.path.join(folder, name + ".ys"), "w", encoding="utf-8") as handle:
        handle.write(script)
    code, text, seconds = tool(["yosys", "-q", "-l", name + ".full.log", name + ".ys"], folder,
                               name + ".log", limit)
    if code is None:
        return "error", f"time-out after {limit} s", seconds
    with open(os.path.join(folder, name + ".full.log"), encoding="utf-8", errors="replace") as log:
        text += log.read()
    counts = re.findall(r"Of those cells (\d+) are proven and (\d+) are unproven", text)
    if not counts:
        return "error", f"exit {code}, no equiv_status count, log {name}.full.log", seconds
    proven, unproven = (int(count) for count in counts[-1])
    detail = f"{proven} of {proven + unproven} pairs proved"
    if code == 0 and unproven == 0 and proven > 0 and "Equivalence successfully proven!" in text:
        return "equal", detail, seconds
    if code != 0 and unproven > 0:
        return "differ", detail, seconds
    return "error", f"exit {code}, {detail}, log {name}.full.log", seconds


def write_aiger(folder, top, copy, limit):
    script = AIGER.format(read=READ.format(top=top, sources=sources(folder, copy, top)), name=copy)
    with open(os.path.join(folder, f"aiger_{copy}.ys"), "w", encoding="utf-8") as handle:
        handle.write(script)
    code, _, seconds = tool(["yosys", "-q", "-l", f"aiger_{copy}.full.log", f"aiger_{copy}.ys"],
                            folder, f"aiger_{copy}.log", limit)
    if code != 0:
        return f"AIGER of {copy}: exit {code}", seconds
    with open(os.path.join(folder, copy + ".aig"), "rb") as handle:
        header = handle.readline().split()
    with open(os.path.join(folder, copy + ".map"), encoding="utf-8") as handle:
        inputs = sum(1 for line in handle if line.startswith("input "))
    # An undriven net would be written as an extra unnamed input
    if int(header[2]) != inputs:
        return f"AIGER of {copy}: {int(header[2])} inputs, {inputs} ports", seconds
    return "", seconds


def sequential(folder, top, gate, limit):
    """Returns (verdict, detail, seconds) from abc dsec on the two AIGER files."""
    total = 0.0
    for copy in ("gold", gate):
        if copy == "gold" and os.path.exists(os.path.join(folder, "gold.aig")):
            continue
        problem, seconds = write_aiger(folder, top, copy, limit)
        total += seconds
        if problem:
            return "error", problem, total
    with open(os.path.join(folder, "gold.map"), encoding="utf-8") as gold_map, \
         open(os.path.join(folder, gate + ".map"), encoding="utf-8") as gate_map:
        if gold_map.read() != gate_map.read():
            return "error", "port order of the AIGER files differs", total
    code, text, seconds = tool(["yosys-abc", "-c", f"dsec -v gold.aig {gate}.aig"], folder,
                               f"dsec_{gate}.log", limit)
    total += seconds
    if code is None:
        return "error", f"dsec time-out after {limit} s", total
    lines = [line.strip() for line in text.splitlines()]
    if code == 0 and any(line.startswith("Networks are equivalent") for line in lines):
        return "equal", "dsec: networks are equivalent", total
    if code == 0 and any(line.startswith("Networks are NOT EQUIVALENT") for line in lines):
        return "differ", "dsec: " + next(line for line in lines if "NOT EQUIVALENT" in line), total
    return "error", f"dsec undecided (exit {code}), log dsec_{gate}.log", total


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

def copy_rtl(folder, name):
    target = os.path.join(folder, name)
    shutil.rmtree(target, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(target, "rtl"))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "mutant-equiv"))
    parser.add_argument("--limit", type=int, default=1200, help="wall-clock seconds per tool run")
    options = parser.parse_args()

    mutants = {row[0]: row for row in run.read_tsv(os.path.join(HERE, "table.tsv"), 9) +
               run.read_tsv(os.path.join(HERE, "targeted.tsv"), 9)}
    proofs = run.read_tsv(os.path.join(HERE, "equiv.tsv"), 5)
    if not proofs:
        raise SystemExit("equiv.tsv holds no row")
    failures = 0

    for ident, top, control_file, control_old, control_new in proofs:
        folder = os.path.join(os.path.abspath(options.build), ident)
        shutil.rmtree(folder, ignore_errors=True)
        os.makedirs(folder)

        # Copies
        if ident not in mutants:
            print(f"row {ident}: not in the mutant tables")
            failures += 1
            continue
        _, _, _, file_path, number, _, old, new, _ = mutants[ident]
        for name in ("gold", "gate", "control"):
            copy_rtl(folder, name)
        if not run.apply(os.path.join(folder, "gate"), file_path, int(number), old, new):
            print(f"row {ident}: line not found in {file_path}")
            failures += 1
            continue
        if not run.apply(os.path.join(folder, "control"), control_file, 0, control_old, control_new):
            print(f"row {ident}: control line not found in {control_file}")
            failures += 1
            continue

        # Proofs
        expected = {"gate": "equal", "control": "differ"}
        for copy in ("gate", "control"):
            for engine, check in (("matched state", matched_state), ("dsec", sequential)):
                verdict, detail, seconds = check(folder, top, copy, options.limit)
                good = verdict == expected[copy]
                failures += 0 if good else 1
                label = "mutant" if copy == "gate" else "control"
                print(f"row {ident} {label:<8} {engine:<14} {verdict:<6} {'ok  ' if good else 'FAIL'} "
                      f"({seconds:.0f} s) {detail}")
                sys.stdout.flush()

    print(f"{len(proofs)} rows, {failures} failed checks")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

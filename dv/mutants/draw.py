#!/usr/bin/env python3
# ============================================================================
# draw.py
# Draws the mutant lines and appends them to the table
# ============================================================================

import argparse
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))

# ----------------------------------------------------------------------------
# Units, files and tests
# ----------------------------------------------------------------------------

UNITS = ["dispatch", "rename", "rob", "issue", "vrf", "ialu", "fpu", "perm", "agu", "mem", "ras"]

# Each ncv_vrf row needs its own top-level build
UNIT_LIMIT    = {"vrf": 1}
DEFAULT_LIMIT = 3
ROWS = 30

TEST_BY_PREFIX = [
    ("ncv_dispatch",     "unit/dispatch"),
    ("ncv_rename",       "unit/rename"),
    ("ncv_rob",          "unit/rename"),
    ("ncv_issue",        "unit/issue"),
    ("ncv_vrf",          "top/vadd_single"),
    ("ncv_ialu",         "unit/ialu"),
    ("ncv_fpu_misc",     "unit/fpu_misc"),
    ("ncv_fpu_cvt",      "unit/fpu_misc"),
    ("ncv_fpu_divsqrt",  "unit/fpu_divsqrt"),
    ("ncv_fpu",          "unit/fpu"),
    ("ncv_perm",         "unit/perm"),
    ("ncv_agu",          "unit/agu"),
    ("ncv_mem",          "unit/mem"),
    ("ncv_ras",          "unit/ras"),
]

CONTROL_WORDS = re.compile(
    r"valid|vld|ready|rdy|state|ptr|count|cnt|credit|flush|kill|full|empty|stall|"
    r"grant|gnt|busy|head|tail|pending|done|ack|alloc|retire|commit")

SKIP_LINE = re.compile(
    r"^\s*(logic|wire|reg|bit|input|output|inout|parameter|localparam|typedef|module|"
    r"endmodule|import|genvar|integer|int|function|endfunction|automatic|for|"
    r"`|assert|assume|cover|property|endproperty|sequence|endsequence)\b"
    r"|\$(display|error|fatal|warning|info|write)|rst_ni|:\s*assert|:\s*cover")

# ----------------------------------------------------------------------------
# Fault operators, tried in this order
# ----------------------------------------------------------------------------

OPERATORS = [
    ("== to !=",    r"(?<![=!<>])==(?!=)",        "!="),
    ("!= to ==",    r"!=(?!=)",                   "=="),
    ("&& to ||",    r"&&",                        "||"),
    ("|| to &&",    r"\|\|",                      "&&"),
    ("< to <=",     r"(?<![<])<(?![<=])",         "<="),
    ("> to >=",     r"(?<![>\-=])>(?![>=])",      ">="),
    ("+ to -",      r"(?<!\+)\+(?![+:=])",        "-"),
    ("- to +",      r"(?<![\-])-(?![\-:>=])",     "+"),
    ("1'b1 to 1'b0", r"1'b1",                     "1'b0"),
    ("1'b0 to 1'b1", r"1'b0",                     "1'b1"),
    ("drop ~",      r"~",                         ""),
    ("drop !",      r"!(?!=)",                    ""),
    ("| to &",      r"(?<![|])\|(?![|\->=])",     "&"),
    ("& to |",      r"(?<![&])&(?![&])",          "|"),
]


def code_part(text):
    """Blanks comments, strings and bracketed selects so operators in them are not drawn."""
    text = re.sub(r"//.*", "", text)
    text = re.sub(r'"[^"]*"', lambda m: " " * len(m.group(0)), text)
    text = re.sub(r"\([^()]*\)'", lambda m: "(" + " " * (len(m.group(0)) - 3) + ")'", text)
    depth = 0
    out = []
    for char in text:
        if char == "[":
            depth += 1
        out.append(" " if depth and char not in "[]" else char)
        if char == "]" and depth:
            depth -= 1
    return "".join(out)


def binary(masked, position):
    before = masked[:position].rstrip()
    return bool(before) and (before[-1].isalnum() or before[-1] in "_)]'")


def fault_for(text):
    masked = code_part(text)
    for name, pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, masked):
            # A unary sign is no fault worth drawing
            if name in ("+ to -", "- to +") and not binary(masked, match.start()):
                continue
            mutated = text[:match.start()] + replacement + text[match.end():]
            return name, mutated
    return None


def assigned_name(text):
    match = re.match(r"^\s*\.(\w+)\s*\(", text)
    if match:
        return match.group(1)
    match = re.match(r"^\s*(?:assign\s+)?([A-Za-z_][\w.]*)\s*(?:\[[^=]*\])?\s*(?:<=|=)(?!=)", text)
    if match:
        return match.group(1)
    return None


def line_class(text):
    name = assigned_name(text)
    words = name if name else " ".join(re.findall(r"[A-Za-z_]\w*", code_part(text)))
    return "control" if CONTROL_WORDS.search(words) else "datapath"


def test_for(file_name):
    for prefix, test in TEST_BY_PREFIX:
        if file_name.startswith(prefix):
            return test
    raise SystemExit(f"no test for {file_name}")


def unit_for(file_name):
    for unit in sorted(UNITS, key=len, reverse=True):
        if file_name.startswith("ncv_" + unit):
            return unit
    return None


# ----------------------------------------------------------------------------
# Candidate lines
# ----------------------------------------------------------------------------

def candidates(source):
    rtl = os.path.join(source, "rtl")
    result = []
    for file_name in sorted(os.listdir(rtl)):
        if not file_name.endswith(".sv") or file_name.endswith("_pkg.sv") or not unit_for(file_name):
            continue
        with open(os.path.join(rtl, file_name), encoding="utf-8") as handle:
            lines = handle.read().split("\n")
        guarded = 0
        for number, text in enumerate(lines, 1):
            stripped = text.strip()
            if re.match(r"`if(n)?def\b", stripped):
                guarded += 1
                continue
            if re.match(r"`endif\b", stripped) and guarded:
                guarded -= 1
                continue
            if guarded or not stripped or stripped.startswith("//") or SKIP_LINE.search(text):
                continue
            result.append(f"rtl/{file_name}:{number}")
    return result


def shuffled(items):
    # The seed is an endless stream of "y", so the order never changes
    run = subprocess.run(["bash", "-c", "shuf --random-source=<(yes)"], input="\n".join(items) + "\n",
                         capture_output=True, text=True, check=True)
    return run.stdout.split()


def read_rows(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            rows.append(line.rstrip("\n").split("\t"))
    return rows


HEADER = """\
# ============================================================================
# table.tsv
# Deliberate test bugs (mutants) for make mutants
# ============================================================================
# Every row is a deliberate test bug. It is applied only to a copy of rtl/
# under the build folder and never to the product. Rows are drawn by
# dv/mutants/draw.py and are appended, never rewritten.
# id\tunit\tclass\tfile\tline\toperator\told\tnew\ttest
"""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--source", required=True, help="folder holding the rtl/ to draw from")
    parser.add_argument("--table", default=os.path.join(HERE, "table.tsv"))
    parser.add_argument("--removed", default=os.path.join(HERE, "removed.tsv"))
    options = parser.parse_args()

    rows = read_rows(options.table)
    taken = {(row[3], row[6]) for row in rows}
    taken |= {(row[3], row[6]) for row in read_rows(options.removed)}
    per_class = {"control": 0, "datapath": 0}
    per_unit = {}
    for row in rows:
        per_class[row[2]] += 1
        per_unit[row[1]] = per_unit.get(row[1], 0) + 1
    next_id = max([int(row[0]) for row in rows] + [0]) + 1

    new_rows = []
    cache = {}
    for place in shuffled(candidates(options.source)):
        if len(rows) + len(new_rows) >= ROWS:
            break
        file_path, number = place.rsplit(":", 1)
        if file_path not in cache:
            with open(os.path.join(options.source, file_path), encoding="utf-8") as handle:
                cache[file_path] = handle.read().split("\n")
        text = cache[file_path][int(number) - 1]
        fault = fault_for(text)
        if not fault:
            continue
        old = text.strip()
        if (file_path, old) in taken:
            continue
        operator, mutated = fault
        unit = unit_for(os.path.basename(file_path))
        kind = line_class(text)
        if per_class[kind] >= ROWS // 2:
            continue
        if per_unit.get(unit, 0) >= UNIT_LIMIT.get(unit, DEFAULT_LIMIT):
            continue
        per_class[kind] += 1
        per_unit[unit] = per_unit.get(unit, 0) + 1
        taken.add((file_path, old))
        new_rows.append([str(next_id), unit, kind, file_path, number, operator, old, mutated.strip(),
                         test_for(os.path.basename(file_path))])
        next_id += 1

    if len(rows) + len(new_rows) < ROWS:
        print(f"only {len(rows) + len(new_rows)} rows could be drawn", file=sys.stderr)
        return 1
    exists = os.path.exists(options.table)
    with open(options.table, "a", encoding="utf-8") as handle:
        if not exists:
            handle.write(HEADER)
        for row in new_rows:
            handle.write("\t".join(row) + "\n")
    print(f"{len(new_rows)} rows added, {len(rows) + len(new_rows)} in the table")
    return 0


if __name__ == "__main__":
    sys.exit(main())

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

# ----------------------------------------------------------------------------
# Targeted draw over the memory forms, FP reductions and RAS classes
# ----------------------------------------------------------------------------

# Each area names its files and, for a shared file, the part of it that is
# drawn: the whole file, the sections under some ruled titles, or the lines
# whose code reads one of some words. A line takes the first area that
# holds it.
AREAS = [
    ("segment", 3, [
        ("ncv_agu_run.sv",         "words",   r"seg|recip|segment"),
        ("ncv_mem_wwalk.sv",       "file",    None),
    ]),
    ("scatter", 3, [
        ("ncv_mem_staq.sv",        "file",    None),
        ("ncv_mem_wreng.sv",       "words",   r"piece_end|piece_mask|StIndexed"),
        ("ncv_mem_wr_ids.sv",      "words",   r"overlap|chain"),
    ]),
    ("faultfirst", 2, [
        ("ncv_mem_ldwb.sv",        "section", ["Status"]),
        ("ncv_mem_readout.sv",     "words",   r"fault"),
        ("ncv_rob.sv",             "words",   r"trim"),
    ]),
    ("coalesce", 3, [
        ("ncv_agu_index.sv",       "section", ["Element address", "Element pieces and read sharing"]),
        ("ncv_mem_ldindex.sv",     "file",    None),
        ("ncv_mem_ldgather.sv",    "section", ["Element walk", "Element extract"]),
    ]),
    ("loadhold", 3, [
        ("ncv_mem_stq.sv",         "words",   r"load_|range_q|lo_q|hi_q|slot_rel"),
    ]),
    ("readout", 2, [
        ("ncv_mem_readout.sv",     "section", ["Read-out select", "Strided assembly", "Merge and write"]),
    ]),
    ("fpreduce", 3, [
        ("ncv_perm_fadd.sv",       "file",    None),
        ("ncv_perm_fadd_beat.sv",  "file",    None),
        ("ncv_perm_fred.sv",       "file",    None),
    ]),
    ("quarantine", 2, [
        ("ncv_mem_rd_ids.sv",      "words",   r"quar"),
        ("ncv_mem_wr_ids.sv",      "words",   r"quar|held"),
    ]),
    ("rasclass", 3, [
        ("ncv_ras.sv",             "words",   r"class_|second|first_event|extra_event"),
        ("ncv_mem_ldwb.sv",        "section", ["Load buffer errors"]),
        ("ncv_mem_ldgather.sv",    "section", ["Load buffer errors"]),
        ("ncv_mem_rdeng.sv",       "section", ["Bus events"]),
        ("ncv_mem_wreng.sv",       "section", ["RAS"]),
    ]),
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

def code_lines(lines):
    """Yields the numbers of the lines that may be drawn."""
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
        yield number


def candidates(source):
    rtl = os.path.join(source, "rtl")
    result = []
    for file_name in sorted(os.listdir(rtl)):
        if not file_name.endswith(".sv") or file_name.endswith("_pkg.sv") or not unit_for(file_name):
            continue
        with open(os.path.join(rtl, file_name), encoding="utf-8") as handle:
            lines = handle.read().split("\n")
        result += [f"rtl/{file_name}:{number}" for number in code_lines(lines)]
    return result


def section_of(lines):
    """Title of the ruled section each line lies in, by line number."""
    rule = re.compile(r"^//\s*[=-]{20,}$")
    titles = {}
    title = ""
    for number, text in enumerate(lines, 1):
        before = lines[number - 2].strip() if number > 1 else ""
        after = lines[number].strip() if number < len(lines) else ""
        if rule.match(before) and rule.match(after) and re.match(r"^//\s*\w", text.strip()):
            title = text.strip()[2:].strip()
        titles[number] = title
    return titles


def in_region(kind, region, text, title):
    if kind == "file":
        return True
    if kind == "section":
        return title in region
    return bool(re.search(region, code_part(text)))


def targeted_candidates(source):
    """Returns the shuffled places of every area and the area of each place."""
    area_of = {}
    for area, _, parts in AREAS:
        for file_name, kind, region in parts:
            path = os.path.join(source, "rtl", file_name)
            with open(path, encoding="utf-8") as handle:
                lines = handle.read().split("\n")
            titles = section_of(lines)
            for number in code_lines(lines):
                place = f"rtl/{file_name}:{number}"
                text = lines[number - 1]
                if place in area_of:
                    continue
                if in_region(kind, region, text, titles[number]):
                    area_of[place] = area
    return shuffled(sorted(area_of)), area_of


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
# {name}
# Deliberate test bugs (mutants) for make mutants
# ============================================================================
# Every row is a deliberate test bug. It is applied only to a copy of rtl/
# under the build folder and never to the product. Rows are drawn by
# dv/mutants/draw.py and are appended, never rewritten.
# id\t{group}\tclass\tfile\tline\toperator\told\tnew\ttest
"""


def line_at(source, cache, place):
    file_path, number = place.rsplit(":", 1)
    if file_path not in cache:
        with open(os.path.join(source, file_path), encoding="utf-8") as handle:
            cache[file_path] = handle.read().split("\n")
    return file_path, int(number), cache[file_path][int(number) - 1]


def draw_units(source, rows, taken, next_id):
    """The first draw, 30 rows over the units."""
    per_class = {"control": 0, "datapath": 0}
    per_unit = {}
    for row in rows:
        per_class[row[2]] += 1
        per_unit[row[1]] = per_unit.get(row[1], 0) + 1

    new_rows = []
    cache = {}
    for place in shuffled(candidates(source)):
        if len(rows) + len(new_rows) >= ROWS:
            break
        file_path, number, text = line_at(source, cache, place)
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
        new_rows.append([str(next_id), unit, kind, file_path, str(number), operator, old,
                         mutated.strip(), test_for(os.path.basename(file_path))])
        next_id += 1

    if len(rows) + len(new_rows) < ROWS:
        print(f"only {len(rows) + len(new_rows)} rows could be drawn", file=sys.stderr)
        return None
    return new_rows


def draw_areas(source, rows, taken, next_id):
    """The targeted draw, a quota of rows in each area."""
    quota = {area: count for area, count, _ in AREAS}
    per_area = {}
    for row in rows:
        per_area[row[1]] = per_area.get(row[1], 0) + 1

    new_rows = []
    cache = {}
    places, area_of = targeted_candidates(source)
    for place in places:
        area = area_of[place]
        if per_area.get(area, 0) >= quota[area]:
            continue
        file_path, number, text = line_at(source, cache, place)
        fault = fault_for(text)
        if not fault:
            continue
        old = text.strip()
        if (file_path, old) in taken:
            continue
        operator, mutated = fault
        per_area[area] = per_area.get(area, 0) + 1
        taken.add((file_path, old))
        new_rows.append([str(next_id), area, line_class(text), file_path, str(number), operator, old,
                         mutated.strip(), test_for(os.path.basename(file_path))])
        next_id += 1

    short = [area for area, count, _ in AREAS if per_area.get(area, 0) < count]
    if short:
        print("too few lines in " + " ".join(short), file=sys.stderr)
        return None
    return new_rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--source", required=True, help="folder holding the rtl/ to draw from")
    parser.add_argument("--table", default=os.path.join(HERE, "table.tsv"))
    parser.add_argument("--targeted", default=os.path.join(HERE, "targeted.tsv"))
    parser.add_argument("--removed", default=os.path.join(HERE, "removed.tsv"))
    parser.add_argument("--areas", action="store_true", help="targeted draw into --targeted")
    options = parser.parse_args()

    # Row ids and lines are unique over both tables and the removed rows
    unit_rows = read_rows(options.table)
    area_rows = read_rows(options.targeted)
    every_row = unit_rows + area_rows + read_rows(options.removed)
    taken = {(row[3], row[6]) for row in every_row}
    next_id = max([int(row[0]) for row in every_row] + [0]) + 1

    if options.areas:
        path, name, group = options.targeted, "targeted.tsv", "area"
        new_rows = draw_areas(options.source, area_rows, taken, next_id)
    else:
        path, name, group = options.table, "table.tsv", "unit"
        new_rows = draw_units(options.source, unit_rows, taken, next_id)
    if new_rows is None:
        return 1

    exists = os.path.exists(path)
    with open(path, "a", encoding="utf-8") as handle:
        if not exists:
            handle.write(HEADER.format(name=name, group=group))
        for row in new_rows:
            handle.write("\t".join(row) + "\n")
    print(f"{len(new_rows)} rows added to {name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

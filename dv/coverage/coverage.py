#!/usr/bin/env python3
# ============================================================================
# coverage.py
# Line, branch and cover-point coverage of the RTL
# ============================================================================

import argparse
import fnmatch
import glob
import os
import re
import shlex
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import run_tests  # noqa: E402

TARGET      = 90.0
RTL_PATTERN = re.compile(r"^rtl/ncv_([a-z0-9]+)(?:_[a-z0-9_]+)?\.sv$")
EXCLUSIONS  = os.path.join(ROOT, "dv", "coverage", "exclusions.tsv")
PLAN        = os.path.join(ROOT, "doc", "verification_plan.rst")
PLAN_TABLE  = "Cover points"
LARGEST     = 10


class CoverageError(Exception):
    pass


# ----------------------------------------------------------------------------
# Test selection
# ----------------------------------------------------------------------------

def plusarg(args, name):
    match = re.search(r"\+" + name + r"=(\S+)", args)
    return match.group(1) if match else ""


# Must give the same name as ncv_cov_write() in ncv_cov_dump.cpp
def data_name(args):
    name  = plusarg(args, "test") or "none"
    trace = plusarg(args, "trace")
    if trace:
        name += "_" + os.path.basename(trace)
    if re.search(r"\+w_after_aw\b", args):
        name += "_waw"
    hold = plusarg(args, "w_hold")
    if hold:
        name += "_wh" + hold
    return name + "_s" + (plusarg(args, "seed") or "1")


def simulator_tests():
    tests = run_tests.read_table(os.path.join(ROOT, "dv", "tests", "tests.tsv"))
    chosen = {}
    seen   = {}
    for test in tests:
        if test["kind"] != "top" and "$SIM" not in test["args"]:
            continue
        name = data_name(test["args"])
        if name in seen:
            raise CoverageError(f"tests {seen[name]} and {test['name']} write the same "
                                f"coverage file {name}.dat")
        seen[name] = test["name"]
        chosen[test["name"]] = name
    if not chosen:
        raise CoverageError("no simulator test in dv/tests/tests.tsv")
    return chosen


# ----------------------------------------------------------------------------
# Test run
# ----------------------------------------------------------------------------

def run_suite(options, chosen, data_dir, log_path):
    for old in glob.glob(os.path.join(data_dir, "*.dat")):
        os.remove(old)
    os.makedirs(data_dir, exist_ok=True)

    names = "|".join(re.escape(name) for name in chosen)
    command = [options.python, os.path.join(ROOT, "dv", "run_tests.py"),
               "--build", os.path.join(options.build, "coverage"),
               "--sim", options.sim, "--python", options.python,
               "--jobs", str(options.jobs), "--no-build", "--only", f"^({names})$"]
    environment = dict(os.environ, NCV_COV_DIR=os.path.abspath(data_dir))
    with open(log_path, "w", encoding="utf-8") as log:
        result = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                env=environment, check=False)
    return result.returncode


def read_results(log_path, chosen):
    status = {}
    closing = False
    with open(log_path, encoding="utf-8", errors="replace") as log:
        for line in log:
            match = re.match(r"^(PASS|KNOWN|FAIL)\s+([\w.\-]+)", line)
            if match:
                status[match.group(2)] = match.group(1).strip()
            if re.match(r"^\d+ passed, \d+ failed$", line.strip()):
                closing = True
    if not closing:
        raise CoverageError(f"no closing line in {log_path}")
    missing = sorted(set(chosen) - set(status))
    if missing:
        raise CoverageError("no result for " + " ".join(missing) + f" in {log_path}")
    return status


# ----------------------------------------------------------------------------
# Coverage data
# ----------------------------------------------------------------------------

def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, line in enumerate(data, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = re.match(r"^C '(.*)' (\d+)$", line)
            if not match:
                raise CoverageError(f"{path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                key, _, value = item.partition("\x02")
                fields[key] = value
            for key in ("f", "l", "t", "o"):
                if key not in fields:
                    raise CoverageError(f"{path}:{number}: point without '{key}'")
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


# The tool's own summary must agree with the parse, point by point
def check_summary(path, points):
    result = subprocess.run(["verilator_coverage", path], capture_output=True, text=True,
                            check=False)
    if result.returncode != 0:
        raise CoverageError(f"verilator_coverage {path} failed: {result.stderr.strip()}")
    for kind in ("line", "branch"):
        match = re.search(r"^\s*" + kind + r"\s*:\s*[\d.]+%\s*\((\d+)/(\d+)\)", result.stdout,
                          re.MULTILINE)
        if not match:
            raise CoverageError(f"no {kind} figure in the verilator_coverage summary")
        ours = [p for p in points if p["t"] == kind]
        hit = sum(1 for p in ours if p["count"] > 0)
        if (hit, len(ours)) != (int(match.group(1)), int(match.group(2))):
            raise CoverageError(f"{kind} points parsed {hit}/{len(ours)}, verilator_coverage "
                                f"reports {match.group(1)}/{match.group(2)}")


# Instances of one module share a source point, which counts as covered when
# any instance reached it
def collapse(points):
    merged = {}
    for point in points:
        if not RTL_PATTERN.match(point["f"]):
            continue
        if point["t"] not in ("line", "branch"):
            raise CoverageError(f"unexpected point type {point['t']} in {point['f']}")
        key = (point["f"], int(point["l"]), int(point.get("n", "0")), point["t"], point["o"])
        merged[key] = merged.get(key, 0) + point["count"]
    return merged


# ----------------------------------------------------------------------------
# Exclusions
# ----------------------------------------------------------------------------

def read_table(path, columns):
    rows = []
    with open(path, encoding="utf-8") as table:
        for number, line in enumerate(table, 1):
            line = line.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            fields = [field for field in line.split("\t") if field != ""]
            if len(fields) != columns:
                raise CoverageError(f"{path}:{number}: expected {columns} tab-separated fields")
            rows.append((number, fields))
    return rows


def source_lines(path, cache={}):
    if path not in cache:
        full = os.path.join(ROOT, path)
        if not os.path.exists(full):
            raise CoverageError(f"source {path} of a coverage point is missing")
        with open(full, encoding="utf-8", errors="replace") as source:
            cache[path] = source.read().split("\n")
    return cache[path]


# A region runs from a line matching the start expression to the next line
# matching the end expression
def excluded_lines(path, kind, pattern):
    lines = source_lines(path)
    chosen = set()
    if kind == "line":
        expression = re.compile(pattern)
        chosen = {k + 1 for k, text in enumerate(lines) if expression.search(text)}
    elif kind == "region":
        start, _, end = pattern.partition(" .. ")
        if not end:
            raise CoverageError(f"region '{pattern}' needs 'START .. END'")
        start, end = re.compile(start), re.compile(end)
        inside = False
        for k, text in enumerate(lines):
            if not inside and start.search(text):
                inside = True
            if inside:
                chosen.add(k + 1)
                if end.search(text) and not start.search(text):
                    inside = False
    else:
        raise CoverageError(f"unknown exclusion kind {kind}")
    return chosen


def apply_exclusions(merged):
    rows = read_table(EXCLUSIONS, 4)
    files = sorted({key[0] for key in merged})
    excluded = {}
    for number, (file_glob, kind, pattern, reason) in rows:
        matched = 0
        for path in fnmatch.filter(files, file_glob):
            lines = excluded_lines(path, kind, pattern)
            for key in merged:
                if key[0] == path and key[1] in lines and key not in excluded:
                    excluded[key] = reason
                    matched += 1
        if matched == 0:
            raise CoverageError(f"{EXCLUSIONS}:{number}: exclusion matches no coverage point")
    return {key: count for key, count in merged.items() if key not in excluded}, excluded


# ----------------------------------------------------------------------------
# Figures
# ----------------------------------------------------------------------------

def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def tally(points, unit_of):
    table = {}
    for key, count in points.items():
        group = unit_of(key[0])
        entry = table.setdefault(group, {"line": [0, 0], "branch": [0, 0]})
        entry[key[3]][1] += 1
        if count > 0:
            entry[key[3]][0] += 1
    return table


def figure(pair):
    hit, total = pair
    if total == 0:
        return f"{'-':>7} {'0/0':>13}"
    return f"{percent(hit, total):6.1f}% {f'{hit}/{total}':>13}"


def coverage_table(title, table):
    lines = [title, f"{'':<28} {'line':>21}   {'branch':>21}"]
    for group in sorted(table):
        entry = table[group]
        lines.append(f"{group:<28} {figure(entry['line']):>21}   {figure(entry['branch']):>21}")
    return lines


# Uncovered points in one file with no covered point between them form an area
def uncovered_areas(points):
    areas = []
    by_file = {}
    for key, count in points.items():
        by_file.setdefault(key[0], []).append((key[1], key[2], count, key))
    for path, entries in by_file.items():
        entries.sort()
        current = None
        for line, _, count, key in entries:
            if count > 0:
                if current:
                    areas.append(current)
                current = None
                continue
            if current is None:
                current = {"file": path, "first": line, "last": line, "points": 0}
            current["last"] = line
            current["points"] += 1
        if current:
            areas.append(current)
    areas.sort(key=lambda area: (-area["points"], area["file"], area["first"]))
    return areas[:LARGEST]


# ----------------------------------------------------------------------------
# Cover points
# ----------------------------------------------------------------------------

def plan_cover_points():
    with open(PLAN, encoding="utf-8") as plan:
        text = plan.read()
    start = text.find(".. list-table:: " + PLAN_TABLE)
    if start < 0:
        raise CoverageError(f"no '{PLAN_TABLE}' table in doc/verification_plan.rst")
    body = text[start:].split("\n")[1:]
    rows = []
    cells = None
    for line in body:
        if line.strip() == "" or line.lstrip().startswith(":"):
            continue
        if not line.startswith("   "):
            break
        match = re.match(r"^   (\*| ) - (.*)$", line)
        if match:
            if match.group(1) == "*":
                cells = []
                rows.append(cells)
            cells.append(match.group(2).strip())
        elif cells is not None and line.startswith("       "):
            cells[-1] += " " + line.strip()
        else:
            raise CoverageError(f"unparsed line in the '{PLAN_TABLE}' table: {line.strip()}")
    if len(rows) < 2 or any(len(row) != 3 for row in rows):
        raise CoverageError(f"the '{PLAN_TABLE}' table does not have three columns")
    return rows[1:]


# The named test reaches and checks its case, so a cover point counts as hit
# when every test named for it passed and the plan does not call it "Not
# reached". Line coverage cannot show these cases because they are operand
# values, not separate statements. A test that passes while the plan says its
# case is not reached cannot decide the point. "every ``name`` test" in the
# test column stands for the tests whose names start with name_, and one of
# them passing is enough.
def cover_points(status):
    results = []
    failures = []
    for point, test_cell, plan_status in plan_cover_points():
        groups = []
        for name in re.findall(r"``([\w.\-]+)``", test_cell):
            if re.search(r"every ``" + re.escape(name) + r"`` test", test_cell):
                groups.append(sorted(test for test in status if test.startswith(name + "_"))
                              or [name])
            else:
                groups.append([name])
        tests = [test for group in groups for test in group]
        if not tests:
            failures.append(f"cover point '{point}' names no test")
            continue
        unknown = [test for test in tests if test not in status]
        if unknown:
            failures.append(f"cover point '{point}' names {' '.join(unknown)}, which is not "
                            f"a simulator test")
            continue
        passed = all(any(status[test] == "PASS" for test in group) for group in groups)
        planned = not re.match(r"not\b", plan_status.lower())
        verdict = "not hit" if not passed else "hit" if planned else "unknown"
        results.append((point, " ".join(tests), verdict,
                        " ".join(status[test] for test in tests)))
        if passed != planned:
            failures.append(f"cover point '{point}': named test "
                            f"{'passed' if passed else 'failed'}, the plan gives "
                            f"'{plan_status[:40]}'")
    return results, failures


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--sim", required=True)
    parser.add_argument("--python", default=sys.executable)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--report-only", action="store_true")
    options = parser.parse_args()

    out_dir  = os.path.join(ROOT, options.build, "coverage")
    data_dir = os.path.join(out_dir, "dat")
    log_path = os.path.join(out_dir, "tests.log")
    merged_path = os.path.join(out_dir, "merged.dat")
    report = []

    try:
        chosen = simulator_tests()

        start = time.time()
        if not options.report_only:
            if not os.path.exists(os.path.join(ROOT, options.sim)):
                raise CoverageError(f"instrumented simulator {options.sim} is missing")
            run_suite(options, chosen, data_dir, log_path)
        status = read_results(log_path, chosen)
        elapsed = time.time() - start

        # Merge passing tests
        passing = sorted(name for name in chosen if status[name] == "PASS")
        files = [os.path.join(data_dir, chosen[name] + ".dat") for name in passing]
        absent = [name for name, path in zip(passing, files) if not os.path.exists(path)]
        if absent:
            raise CoverageError("passing tests wrote no coverage file: " + " ".join(absent))
        if not files:
            raise CoverageError("no simulator test passed, nothing to merge")
        result = subprocess.run(["verilator_coverage", "--write", merged_path] + files,
                                capture_output=True, text=True, check=False)
        if result.returncode != 0:
            raise CoverageError("verilator_coverage merge failed: " + result.stderr.strip())
        points = read_points(merged_path)
        check_summary(merged_path, points)

        merged = collapse(points)
        if not merged:
            raise CoverageError("no RTL coverage point in the merged data")
        kept, excluded = apply_exclusions(merged)

        # Per file, unit and total
        failed = [f"{name} ({status[name].lower()})" for name in sorted(chosen)
                  if status[name] != "PASS"]
        report.append(f"simulator tests: {len(passing)} of {len(chosen)} passed and merged")
        if failed:
            report.append("not merged: " + ", ".join(failed))
        if not options.report_only:
            report.append(f"test run: {elapsed:.0f} s at {options.jobs} jobs")
        report.append(f"excluded points: {len(excluded)} (dv/coverage/exclusions.tsv)")
        report.append("")
        report += coverage_table("Per file", tally(kept, lambda path: path[4:]))
        report.append("")
        units = tally(kept, lambda path: "ncv_" + RTL_PATTERN.match(path).group(1))
        report += coverage_table("Per unit", units)
        report.append("")
        total = tally(kept, lambda path: "total")["total"]
        report += coverage_table("Total", {"total": total})

        unbuilt = sorted(os.path.relpath(path, ROOT)
                         for path in glob.glob(os.path.join(ROOT, "rtl", "ncv_*.sv"))
                         if os.path.relpath(path, ROOT) not in {key[0] for key in merged})
        if unbuilt:
            report.append("")
            report.append("RTL files with no coverage point: " + " ".join(unbuilt))

        report.append("")
        report.append("Largest uncovered areas (points, file:lines, first line)")
        for area in uncovered_areas(kept):
            text = source_lines(area["file"])[area["first"] - 1].strip()
            report.append(f"{area['points']:>5}  {area['file']}:{area['first']}-{area['last']}"
                          f"  {text[:60]}")

        report.append("")
        report.append("Cover points of the verification plan (result of the named test)")
        results, failures = cover_points(status)
        for point, test, verdict, detail in results:
            report.append(f"{verdict:<8} {test:<16} {detail:<6} {point}")

        report.append("")
        line_figure = percent(*total["line"])
        branch_figure = percent(*total["branch"])
        met = line_figure >= TARGET and branch_figure >= TARGET
        report.append(f"line {line_figure:.1f}%, branch {branch_figure:.1f}%, target "
                      f"{TARGET:.0f}% of each: {'met' if met else 'not met'}")
        for failure in failures:
            report.append("error: " + failure)
        code = 0 if met and not failures else 1

    except (CoverageError, OSError, re.error) as error:
        report.append(f"coverage: error: {error}")
        code = 1

    text = "\n".join(report) + "\n"
    sys.stdout.write(text)
    os.makedirs(out_dir, exist_ok=True)
    with open(os.path.join(out_dir, "report.txt"), "w", encoding="utf-8") as output:
        output.write(text)
    return code


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# ============================================================================
# run_tests.py
# Test runner for unit and top-level tests
# ============================================================================
"""Runs every test in dv/tests/tests.tsv and the unit tests named on the
command line, then prints one closing line "N passed, M failed".

It exits non-zero when a test failed that doc/known_issues.rst does not list.
A test that cannot build, crashes or times out counts as failed.
"""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


def read_table(path):
    tests = []
    with open(path, encoding="utf-8") as table:
        for number, line in enumerate(table, 1):
            line = line.rstrip("\n")
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            fields = line.split("\t")
            fields = [f for f in fields if f != ""]
            if len(fields) != 4:
                raise SystemExit(f"{path}:{number}: expected 4 tab-separated fields")
            name, kind, timeout, args = fields
            if kind not in ("top", "cmd"):
                raise SystemExit(f"{path}:{number}: unknown kind {kind}")
            tests.append({"name": name, "kind": kind, "timeout": int(timeout), "args": args})
    return tests


def known_issues(path):
    names = set()
    if not os.path.exists(path):
        return names
    # Only the table of section 1 lists failing tests
    in_table = False
    found = False
    with open(path, encoding="utf-8") as doc:
        for line in doc:
            if line.startswith(".. list-table::"):
                in_table = line.strip() == ".. list-table:: Failing tests"
                found = found or in_table
                continue
            if re.match(r"^2 ", line):
                break
            match = re.match(r"^\s*\*\s+-\s+``([\w.\-]+)``", line)
            if in_table and match:
                names.add(match.group(1))
    if not found:
        raise SystemExit(f"{path}: no failing-tests table found")
    return names


def expand(text, options):
    return (text.replace("$PYTHON", options.python).replace("$BUILD", options.build)
            .replace("$SIM", options.sim))


def run_one(test, options, sim_ok):
    name = test["name"]
    log_dir = os.path.join(options.build, "tests")
    os.makedirs(log_dir, exist_ok=True)
    log_path = os.path.join(log_dir, name + ".log")
    if test["kind"] == "top":
        if not sim_ok:
            return name, False, "simulator did not build", 0.0
        command = [options.sim] + shlex.split(expand(test["args"], options))
    else:
        command = ["bash", "-c", expand(test["args"], options)]
    start = time.time()
    try:
        with open(log_path, "w", encoding="utf-8") as log:
            result = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=test["timeout"], check=False)
        passed = result.returncode == 0
        reason = "" if passed else f"exit code {result.returncode}, log {log_path}"
    except subprocess.TimeoutExpired:
        passed = False
        reason = f"timed out after {test['timeout']} s, log {log_path}"
    elapsed = time.time() - start
    if not passed:
        with open(log_path, encoding="utf-8", errors="replace") as log:
            tail = log.readlines()[-6:]
        reason += ("\n    " + "    ".join(tail).rstrip()) if tail else ""
    return name, passed, reason, elapsed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--sim", default="build/sim/Vncv_tb")
    parser.add_argument("--python", default=sys.executable)
    parser.add_argument("--unit", default="")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--no-build", action="store_true", help="use the simulator as built")
    options = parser.parse_args()

    tests = read_table(os.path.join(ROOT, "dv", "tests", "tests.tsv"))
    for target in options.unit.split():
        tests.append({"name": target, "kind": "cmd", "timeout": 900,
                      "args": f"make -s {target}"})
    if options.only:
        tests = [t for t in tests if re.search(options.only, t["name"])]

    # One simulator build serves every top-level test
    sim_ok = True
    if any(t["kind"] == "top" for t in tests) and not options.no_build:
        build = subprocess.run(["make", "-s", "sim", f"BUILD={options.build}"], cwd=ROOT,
                               check=False)
        sim_ok = build.returncode == 0 and os.path.exists(os.path.join(ROOT, options.sim))
        if not sim_ok:
            print("simulator build failed, every top-level test fails")
    elif not os.path.exists(os.path.join(ROOT, options.sim)):
        sim_ok = False

    known = known_issues(os.path.join(ROOT, "doc", "known_issues.rst"))
    passed = 0
    failed = 0
    unexpected = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        futures = [pool.submit(run_one, t, options, sim_ok) for t in tests]
        for future in futures:
            name, ok, reason, elapsed = future.result()
            if ok:
                passed += 1
                print(f"PASS  {name} ({elapsed:.1f} s)")
            else:
                failed += 1
                tag = "KNOWN" if name in known else "FAIL "
                print(f"{tag} {name}: {reason}")
                if name not in known:
                    unexpected.append(name)
            sys.stdout.flush()

    if unexpected:
        print("failing tests not in doc/known_issues.rst: " + " ".join(unexpected))
    print(f"{passed} passed, {failed} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())

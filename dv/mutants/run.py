#!/usr/bin/env python3
# ============================================================================
# run.py
# Applies each mutant to a copy and runs its test
# ============================================================================

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
TREE = ROOT

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

# Each unit test runs from its own folder with the copy as its root and its
# binaries in the row's build folder.
UNIT_TESTS = {
    "unit/dispatch": ("dv/unit/dispatch", "ROOT", "BUILD_DIR", "test"),
    "unit/rename":   ("dv/unit/rename",   "ROOT", "BUILD_DIR", "test"),
    "unit/issue":    ("dv/unit/issue",    "ROOT", "BUILD_DIR", "test"),
    "unit/ialu":     ("dv/unit/ialu",     "REPO", "IALU_BUILD", "test"),
    "unit/fpu_misc": ("dv/unit/fpu_misc", "ROOT", "BUILD_DIR", "test"),
    "unit/perm":     ("dv/unit/perm",     "REPO", "PERM_BUILD", "test"),
    "unit/agu":      ("dv/unit/agu",      "ROOT", "BUILD_DIR", "test"),
    "unit/mem":      ("dv/unit/mem",      "ROOT", "BUILD_DIR", "test"),
    "unit/ras":      ("dv/unit/ras",      "ROOT", "BUILD_DIR", "test"),
}

# Top-level tests use the plusargs of dv/tests/tests.tsv
TOP_PLUSARGS = {
    "top/vadd_single": "+test=vadd_single +seed=1 +verilator+rand+reset+2 +verilator+seed+3",
}

CRASH = re.compile(r"Segmentation fault|Bus error|Floating point exception|Illegal instruction|"
                   r"didn't converge|did not converge")
FAILED_TARGET = re.compile(r"^make(?:\[\d+\])?: \*\*\* \[[^\]]*?:\d+: (\S+)\] ", re.M)
STRONG = re.compile(r"FAIL|ERROR|%Error|[Aa]ssert|watchdog|mismatch|no progress|expected|differ")
WEAK = re.compile(r"error|fail|timeout", re.I)


def commands(test, copy, build):
    """Returns the build command, the run command and its folder."""
    if test in UNIT_TESTS:
        folder, root_var, build_var, target = UNIT_TESTS[test]
        make = f"make -s -C {TREE}/{folder} {root_var}={copy} {build_var}={build}"
        return None, f"{make} {target}", TREE
    if test == "unit/fpu":
        make = f"make -s -C {copy} -f {TREE}/dv/unit/fpu/test.mk FPU_BUILD={build}"
        return None, f"{make} test-fpu", TREE
    if test in TOP_PLUSARGS:
        build_command = f"make -s -C {copy} sim BUILD={build} JOBS=2"
        return build_command, f"{build}/sim/Vncv_tb {TOP_PLUSARGS[test]}", TREE
    return None, None, None


def test_present(test):
    if test in UNIT_TESTS:
        return os.path.exists(os.path.join(TREE, UNIT_TESTS[test][0], "Makefile"))
    if test == "unit/fpu":
        return os.path.exists(os.path.join(TREE, "dv/unit/fpu/test.mk"))
    return test in TOP_PLUSARGS


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------

def read_tsv(path, width):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != width:
                raise SystemExit(f"{path}:{number}: expected {width} tab-separated fields")
            rows.append(fields)
    return rows


def make_copy(copy):
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    shutil.copytree(os.path.join(TREE, "rtl"), os.path.join(copy, "rtl"), symlinks=True)
    for name in sorted(os.listdir(TREE)):
        if name not in ("rtl", "build", ".git"):
            os.symlink(os.path.join(TREE, name), os.path.join(copy, name))


def apply(copy, file_path, number, old, new):
    """Replaces the recorded line, or the matching line nearest to it if it has moved."""
    path = os.path.join(copy, file_path)
    if not os.path.exists(path):
        return False
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    places = [index for index, text in enumerate(lines) if text.strip() == old]
    if not places:
        return False
    index = min(places, key=lambda place: abs(place + 1 - number))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return True


# ----------------------------------------------------------------------------
# One run
# ----------------------------------------------------------------------------

def shell(command, folder, log, limit):
    start = time.time()
    process = subprocess.Popen(["bash", "-c", command], cwd=folder, stdout=log,
                               stderr=subprocess.STDOUT, start_new_session=True)
    try:
        code = process.wait(timeout=limit)
    except subprocess.TimeoutExpired:
        # The whole group is ended, because a simulator started under make
        # would otherwise outlive its shell
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        code = None
    return code, time.time() - start


def evidence(text):
    lines = [line for line in text.splitlines() if not line.startswith("make")]
    for pattern in (STRONG, WEAK):
        for line in lines:
            if pattern.search(line):
                return line.strip()[:160]
    lines = [line for line in lines if line.strip()]
    return lines[-1].strip()[:160] if lines else ""


def run_test(test, copy, build, limit, build_limit):
    """Returns (outcome, detail, seconds). Outcome is pass, fail, build, timeout or crash."""
    build_command, run_command, folder = commands(test, copy, build)
    log_path = os.path.join(os.path.dirname(build), os.path.basename(build) + ".log")
    os.makedirs(build, exist_ok=True)
    seconds = 0.0
    with open(log_path, "w", encoding="utf-8") as log:
        if build_command:
            code, seconds = shell(build_command, folder, log, build_limit)
            if code is None:
                return "timeout", f"build exceeded {build_limit} s", seconds
            if code != 0:
                return "build", f"build failed, log {log_path}", seconds
        code, elapsed = shell(run_command, folder, log, limit)
        seconds += elapsed
    with open(log_path, encoding="utf-8", errors="replace") as log:
        text = log.read()
    if code is None:
        return "timeout", f"exceeded {limit} s, log {log_path}", seconds
    if code == 0:
        return "pass", "", seconds
    if CRASH.search(text) or code < 0:
        return "crash", f"{CRASH.search(text).group(0) if CRASH.search(text) else code}, log {log_path}", seconds
    failed = FAILED_TARGET.findall(text)
    if failed and failed[-1].startswith(build):
        return "build", f"build failed, log {log_path}", seconds
    return "fail", evidence(text), seconds


def rebuilt(build, mutated):
    """True if a test binary in the build folder is newer than the mutated file."""
    changed = os.path.getmtime(mutated)
    for folder, _, names in os.walk(build):
        for name in names:
            path = os.path.join(folder, name)
            if os.access(path, os.X_OK) and not os.path.islink(path) and os.path.getmtime(path) > changed:
                return True
    return False


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--only", default="", help="comma-separated row ids")
    parser.add_argument("--limit", type=int, default=1200, help="wall-clock seconds per test")
    # A top-level row builds the whole simulator, which alone can take
    # longer than a test while other rows compile beside it
    parser.add_argument("--build-limit", type=int, default=3600,
                        help="wall-clock seconds for the simulator build of a top-level row")
    parser.add_argument("--tree", default=ROOT, help="checkout whose rtl/ and dv/ are used")
    options = parser.parse_args()
    global TREE
    TREE = os.path.abspath(options.tree)
    build_root = os.path.abspath(options.build)
    os.makedirs(build_root, exist_ok=True)

    rows = read_tsv(os.path.join(HERE, "table.tsv"), 9) + read_tsv(os.path.join(HERE, "targeted.tsv"), 9)
    waived = {row[0]: row[1] for row in read_tsv(os.path.join(HERE, "waivers.tsv"), 2)}
    if len(waived) > 2:
        raise SystemExit("at most two mutants may be waived")
    if options.only:
        wanted = options.only.split(",")
        rows = sorted((row for row in rows if row[0] in wanted), key=lambda row: wanted.index(row[0]))
    started = time.time()

    # Unmutated tests
    tests = sorted({row[8] for row in rows if test_present(row[8])})
    base_copy = os.path.join(build_root, "base")
    make_copy(base_copy)
    baseline = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        futures = {test: pool.submit(run_test, test, base_copy,
                                     os.path.join(build_root, "base-build", test.replace("/", "-")),
                                     options.limit, options.build_limit) for test in tests}
        for test, future in futures.items():
            outcome, detail, seconds = future.result()
            baseline[test] = outcome == "pass"
            print(f"base     {test:<16} {'pass' if outcome == 'pass' else 'FAIL ' + outcome} "
                  f"({seconds:.0f} s) {detail}".rstrip())
            sys.stdout.flush()

    def one(row):
        ident, unit, kind, file_path, number, operator, old, new, test = row
        if not test_present(test):
            return "not run", "pending: no unit test yet", 0.0
        if not baseline.get(test):
            return "not run", f"{test} fails without the mutant", 0.0
        copy = os.path.join(build_root, ident)
        make_copy(copy)
        if not apply(copy, file_path, int(number), old, new):
            return "not run", "line gone", 0.0
        # A unit test starts from the unmutated build. The copy keeps the
        # times of the tree's files, so make rebuilds only the benches that
        # read the mutated file.
        build = os.path.join(copy, "build")
        if not test.startswith("top/"):
            shutil.copytree(os.path.join(build_root, "base-build", test.replace("/", "-")), build,
                            symlinks=True)
        outcome, detail, seconds = run_test(test, copy, build, options.limit, options.build_limit)
        if outcome == "fail":
            shutil.rmtree(os.path.join(copy, "build"), ignore_errors=True)
            return "killed", detail, seconds
        if outcome == "pass" and not rebuilt(build, os.path.join(copy, file_path)):
            return "not run", "no bench was rebuilt from the mutated file", seconds
        if outcome == "pass":
            return "survived", waived.get(ident, ""), seconds
        return "not run", f"{outcome}: {detail}", seconds

    killed = survived = broken = 0
    unwaived = []
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        # Top-level rows go first, because their build is the longest step
        order = sorted(rows, key=lambda row: not row[8].startswith("top/"))
        futures = {row[0]: pool.submit(one, row) for row in order}
        for row in rows:
            future = futures[row[0]]
            result, detail, seconds = future.result()
            if result == "killed":
                killed += 1
            elif result == "survived":
                survived += 1
                if row[0] not in waived:
                    unwaived.append(row[0])
                detail = f"waived: {detail}" if row[0] in waived else "not waived"
            else:
                broken += 1
            results.append([row[0], result, row[8], f"{seconds:.0f}", detail])
            print(f"mutant {row[0]:>3} {result:<8} {row[8]:<16} {row[3]}:{row[4]} "
                  f"({seconds:.0f} s) {detail}".rstrip())
            sys.stdout.flush()

    with open(os.path.join(build_root, "results.tsv"), "w", encoding="utf-8") as handle:
        handle.write("# id\tresult\ttest\tseconds\tdetail\n")
        for result in results:
            handle.write("\t".join(result) + "\n")

    if broken:
        print(f"{broken} mutants could not run")
    if unwaived:
        print("survivors not waived: " + " ".join(unwaived))
    print(f"total {time.time() - started:.0f} s with {options.jobs} jobs")
    print(f"{killed} killed, {survived} survived")
    return 1 if broken or unwaived or any(not ok for ok in baseline.values()) else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# =============================================================================
# run.py : applies each mutant to a copy and runs its test
# =============================================================================
#
# The simulator commands come from the Makefile through the environment:
# MUTANT_SIM_CHECK builds the testbench, MUTANT_SIM_RUN runs one test with
# @TEST@ and @SEED@ in place of its name and seed.

import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

COLUMNS = ["id", "file", "line", "old", "new", "operator", "test", "seed", "unit", "class"]
SKIP = {"build", ".git"}


# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
def setting(name):
    value = os.environ.get(name)
    if not value:
        sys.exit("mutants: %s is not set (run make mutants)" % name)
    return value


ROOT = os.getcwd()
WORK = os.path.join(ROOT, setting("MUTANT_DIR"))
JOBS = int(setting("MUTANT_JOBS"))
TIMEOUT = int(setting("MUTANT_TIMEOUT"))
SIM_CHECK = setting("MUTANT_SIM_CHECK")
SIM_RUN = setting("MUTANT_SIM_RUN")
BUILD_ERROR = re.compile(setting("MUTANT_BUILD_ERROR_RE"), re.MULTILINE)
RUN_ERROR = re.compile(setting("MUTANT_RUN_ERROR_RE"), re.MULTILINE)


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
def read_table(path):
    if not os.path.isfile(path):
        sys.exit("mutants: %s is missing (dv/mutants/draw.py draws it)" % path)
    rows = []
    with open(path) as handle:
        for number, text in enumerate(handle, start=1):
            if text.startswith("#") or not text.strip():
                continue
            fields = text.rstrip("\n").split("\t")
            if fields == COLUMNS:
                continue
            if len(fields) != len(COLUMNS) or not fields[2].isdigit() or not fields[7].isdigit():
                sys.exit("mutants: %s:%d: unparsed row" % (path, number))
            rows.append(dict(zip(COLUMNS, fields)))
    if not rows:
        sys.exit("mutants: %s holds no mutant" % path)
    ids = [row["id"] for row in rows]
    if len(set(ids)) != len(ids):
        sys.exit("mutants: %s repeats an id" % path)
    return rows


# -----------------------------------------------------------------------------
# Copy, apply, build and run
# -----------------------------------------------------------------------------
def make_copy(name):
    folder = os.path.join(WORK, name)
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    for entry in os.listdir(ROOT):
        if entry in SKIP:
            continue
        source = os.path.join(ROOT, entry)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(folder, entry), symlinks=True)
        else:
            shutil.copy2(source, os.path.join(folder, entry))
    return folder


def apply_mutant(folder, row):
    path = os.path.join(folder, row["file"])
    if not os.path.isfile(path):
        return "file gone"
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return "line gone"
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return None


def shell(command, folder, log):
    with open(log, "w") as handle:
        try:
            result = subprocess.run(
                ["bash", "-c", command],
                cwd=folder,
                stdout=handle,
                stderr=subprocess.STDOUT,
                stdin=subprocess.DEVNULL,
                timeout=TIMEOUT,
            )
            return result.returncode
        except subprocess.TimeoutExpired:
            return None


def run_test(folder, test, seed):
    """Returns (outcome, detail) with outcome pass, fail, build-error or time-out."""
    if shell(SIM_CHECK, folder, os.path.join(folder, "build_check.log")) != 0:
        return "build-error", "the testbench does not build"
    log = os.path.join(folder, "run.log")
    command = SIM_RUN.replace("@TEST@", test).replace("@SEED@", seed)
    code = shell(command, folder, log)
    with open(log, errors="replace") as handle:
        text = handle.read()
    if code is None:
        return "time-out", "wall-clock time-out of %d s" % TIMEOUT
    if BUILD_ERROR.search(text):
        return "build-error", "build error in the run"
    if code != 0:
        return "fail", "exit code %d" % code
    if "TEST FAILED" in text:
        return "fail", "TEST FAILED line"
    if RUN_ERROR.search(text):
        return "fail", "error message"
    if not re.search(r"^TEST PASSED( |$)", text, re.MULTILINE):
        return "fail", "no TEST PASSED line"
    return "pass", ""


def baseline(key):
    test, seed = key
    folder = make_copy("base_%s_%s" % (test, seed))
    return run_test(folder, test, seed)


def judge(row, base):
    start = time.time()
    if base[0] != "pass":
        return "not judged", "test fails without the mutant (%s)" % base[1], 0
    folder = make_copy(row["id"])
    problem = apply_mutant(folder, row)
    if problem:
        return "not judged", problem, 0
    outcome, detail = run_test(folder, row["test"], row["seed"])
    seconds = int(time.time() - start)
    if outcome == "fail":
        return "killed", detail, seconds
    if outcome == "pass":
        return "survived", "", seconds
    return "not judged", detail, seconds


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    if len(sys.argv) != 2:
        sys.exit("usage: run.py TABLE")
    rows = read_table(sys.argv[1])
    os.makedirs(WORK, exist_ok=True)

    keys = sorted({(row["test"], row["seed"]) for row in rows})
    with concurrent.futures.ThreadPoolExecutor(JOBS) as pool:
        bases = dict(zip(keys, pool.map(baseline, keys)))
        results = list(pool.map(lambda row: judge(row, bases[(row["test"], row["seed"])]), rows))

    counts = {"killed": 0, "survived": 0, "not judged": 0}
    report = os.path.join(WORK, "report.tsv")
    with open(report, "w") as handle:
        handle.write("id\tunit\tclass\toperator\ttest\tseed\tresult\tseconds\tdetail\n")
        for row, (result, detail, seconds) in zip(rows, results):
            counts[result] += 1
            print("%-10s  %-4s  %-8s  %-7s  %-16s  %-24s  %s" % (
                result, row["id"], row["unit"], row["class"], row["operator"], row["test"], detail))
            handle.write("\t".join([row["id"], row["unit"], row["class"], row["operator"], row["test"],
                                    row["seed"], result, str(seconds), detail]) + "\n")
    print("mutants: %d killed, %d survived, %d not judged (report in %s)" % (
        counts["killed"], counts["survived"], counts["not judged"], os.path.relpath(report, ROOT)))
    sys.exit(0 if counts["survived"] == 0 and counts["not judged"] == 0 else 1)


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
# =============================================================================
# run.py : applies each mutant to a copy and runs its test
# =============================================================================
#
# The simulator commands come from the Makefile through the environment.
# MUTANT_SIM_CHECK builds the top-level testbench and MUTANT_SIM_RUN runs one
# line of the test list, with @TEST@ and @SEED@ in place of its name and seed.
# MUTANT_UNIT_CHECK and MUTANT_UNIT_RUN do the same for a line of the unit test
# list, with @TOP@ and @LIST@ in place of its top and file list as well.

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

COLUMNS = ["id", "file", "line", "old", "new", "operator", "test", "seed", "unit", "class"]
SKIP = {"build", ".git"}
MAX_WAIVERS = 2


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
TEST_LIST = setting("MUTANT_TEST_LIST")
UNIT_LIST = setting("MUTANT_UNIT_LIST")
SIM_CHECK = setting("MUTANT_SIM_CHECK")
SIM_RUN = setting("MUTANT_SIM_RUN")
UNIT_CHECK = setting("MUTANT_UNIT_CHECK")
UNIT_RUN = setting("MUTANT_UNIT_RUN")
TOP_LISTS = [setting("MUTANT_RTL_SIM_F"), setting("MUTANT_TB_F")]
DESIGN_TOP = setting("MUTANT_DESIGN_TOP")
YOSYS = os.environ.get("MUTANT_YOSYS", "yosys")
BUILD_ERROR = re.compile(setting("MUTANT_BUILD_ERROR_RE"), re.MULTILINE)
RUN_ERROR = re.compile(setting("MUTANT_RUN_ERROR_RE"), re.MULTILINE)


# -----------------------------------------------------------------------------
# Table, test lists and waivers
# -----------------------------------------------------------------------------
def read_table(path):
    if not os.path.isfile(path):
        sys.exit("mutants: %s is missing (dv/mutants/draw.py draws it)" % path)
    rows = []
    commit = None
    with open(path) as handle:
        for number, text in enumerate(handle, start=1):
            draw = re.match(r"# Draw with seed \S+ at commit (\S+) (from|with local changes) ", text)
            if draw:
                # lines drawn from changed sources have no commit to follow
                commit = draw.group(1) if draw.group(2) == "from" else None
            if text.startswith("#") or not text.strip():
                continue
            fields = text.rstrip("\n").split("\t")
            if fields == COLUMNS:
                continue
            if len(fields) != len(COLUMNS) or not fields[2].isdigit() or not fields[7].isdigit():
                sys.exit("mutants: %s:%d: unparsed row" % (path, number))
            row = dict(zip(COLUMNS, fields))
            row["commit"] = commit
            rows.append(row)
    if not rows:
        sys.exit("mutants: %s holds no mutant" % path)
    ids = [row["id"] for row in rows]
    if len(set(ids)) != len(ids):
        sys.exit("mutants: %s repeats an id" % path)
    return rows


def read_lines(path):
    if not os.path.isfile(path):
        sys.exit("mutants: %s is missing" % path)
    with open(path) as handle:
        return [(number, text.split()) for number, text in enumerate(handle, start=1)
                if text.strip() and not text.lstrip().startswith("#")]


def read_unit_list(path):
    """Maps (top, test, seed) to the line's file list."""
    lines = {}
    for number, fields in read_lines(path):
        if len(fields) != 4:
            sys.exit("mutants: %s:%d: unparsed line" % (path, number))
        top, file_list, test, seed = fields
        lines[(top, test, seed)] = file_list
    return lines


def read_test_list(path):
    return {(fields[0], fields[1]) for _number, fields in read_lines(path) if len(fields) >= 2}


def read_waivers(path, rows):
    """Maps a mutant id to the written reason it is waived."""
    waivers = {}
    if not os.path.exists(path):
        return waivers
    ids = {row["id"] for row in rows}
    with open(path) as handle:
        for number, text in enumerate(handle, start=1):
            if text.startswith("#") or not text.strip():
                continue
            fields = text.rstrip("\n").split("\t")
            if len(fields) != 2 or fields[0] not in ids or not fields[1].strip():
                sys.exit("mutants: %s:%d: unparsed waiver (id, tab, reason)" % (path, number))
            waivers[fields[0]] = fields[1].strip()
    if len(waivers) > MAX_WAIVERS:
        sys.exit("mutants: %s waives %d mutants, at most %d may be waived" % (path, len(waivers), MAX_WAIVERS))
    return waivers


def list_includes(file_list, seen=None):
    """Include folders that a file list names, following -f."""
    seen = set() if seen is None else seen
    folders = []
    if file_list in seen or not os.path.isfile(file_list):
        return folders
    seen.add(file_list)
    with open(file_list) as handle:
        words = handle.read().split()
    for index, word in enumerate(words):
        if word.startswith("+incdir+"):
            folders += [folder for folder in word[len("+incdir+"):].split("+") if folder]
        elif word == "-f" and index + 1 < len(words):
            folders += list_includes(os.path.normpath(words[index + 1]), seen)
    return folders


def list_files(file_list, seen=None):
    """Source files that a file list reads, following -f and -F."""
    seen = set() if seen is None else seen
    files = set()
    if file_list in seen or not os.path.isfile(file_list):
        return files
    seen.add(file_list)
    with open(file_list) as handle:
        words = handle.read().split()
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F") and index + 1 < len(words):
            nested = words[index + 1]
            if word == "-F":
                nested = os.path.join(os.path.dirname(file_list), nested)
            files |= list_files(os.path.normpath(nested), seen)
            index += 2
            continue
        if word in ("-v", "-y") and index + 1 < len(words):
            files.add(os.path.normpath(words[index + 1]))
            index += 2
            continue
        if not word.startswith(("+", "-")):
            files.add(os.path.normpath(word))
        index += 1
    return files


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
class Test:
    """One line of a test list, with the commands that build and run it."""

    def __init__(self, row, unit_lines, top_tests):
        self.name = row["test"]
        self.seed = row["seed"]
        self.problem = None
        if self.name.startswith("unit:"):
            fields = self.name.split(":")
            if len(fields) != 4:
                self.problem = "unparsed unit test %s" % self.name
                return
            _kind, top, test, seed = fields
            if seed != self.seed:
                self.problem = "seed column %s differs from the test's seed %s" % (self.seed, seed)
                return
            file_list = unit_lines.get((top, test, seed))
            if file_list is None:
                self.problem = "%s is not a line of %s" % (self.name, UNIT_LIST)
                return
            substitute = {"@TOP@": top, "@LIST@": file_list, "@TEST@": test, "@SEED@": seed}
            self.check = fill(UNIT_CHECK, substitute)
            self.run = fill(UNIT_RUN, substitute)
            self.sources = list_files(file_list)
            self.includes = list_includes(file_list)
            self.design = top[len("tb_"):] if top.startswith("tb_") else top
        else:
            if (self.name, self.seed) not in top_tests:
                self.problem = "%s seed %s is not a line of %s" % (self.name, self.seed, TEST_LIST)
                return
            substitute = {"@TEST@": self.name, "@SEED@": self.seed}
            self.check = fill(SIM_CHECK, substitute)
            self.run = fill(SIM_RUN, substitute)
            self.sources = set()
            self.includes = []
            for file_list in TOP_LISTS:
                self.sources |= list_files(file_list)
                self.includes += list_includes(file_list)
            self.design = DESIGN_TOP

    @property
    def key(self):
        return (self.name, self.seed)


def fill(command, substitute):
    for word, value in substitute.items():
        command = command.replace(word, value)
    return command


# -----------------------------------------------------------------------------
# Copy, apply, build and run
# -----------------------------------------------------------------------------
def make_copy(name):
    folder = os.path.join(WORK, name)
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    for entry in os.listdir(ROOT):
        if entry in SKIP or entry.startswith("build"):
            continue
        source = os.path.join(ROOT, entry)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(folder, entry), symlinks=True)
        else:
            shutil.copy2(source, os.path.join(folder, entry))
    return folder


def moved_line(commit, path, number):
    """The drawn line's number now, from git's changes since the draw commit.

    Returns (number, reason): number is None when the line was changed or
    deleted since, and reason is empty when the history cannot tell.
    """
    if commit is None:
        return None, ""
    try:
        # a row moved to a file made after its draw counts from the file's first commit
        present = subprocess.run(["git", "cat-file", "-e", "%s:%s" % (commit, path)], cwd=ROOT,
                                 capture_output=True).returncode == 0
        if not present:
            added = subprocess.run(["git", "log", "--diff-filter=A", "--format=%H", "--", path], cwd=ROOT,
                                   capture_output=True, text=True, check=True).stdout.split()
            if not added:
                return None, ""
            commit = added[-1]
        result = subprocess.run(["git", "diff", "-U0", "--no-color", commit, "--", path], cwd=ROOT,
                                capture_output=True, text=True, check=True)
    except (OSError, subprocess.CalledProcessError):
        return None, ""
    shift = 0
    for hunk in re.finditer(r"^@@ -(\d+)(?:,(\d+))? \+(\d+)(?:,(\d+))? @@", result.stdout, re.MULTILINE):
        old_start, old_count = int(hunk.group(1)), int(hunk.group(2) or 1)
        new_count = int(hunk.group(4) or 1)
        if old_count == 0:
            if old_start < number:
                shift += new_count
            continue
        if old_start <= number < old_start + old_count:
            return None, "line changed since commit %s" % commit
        if old_start + old_count <= number:
            shift += new_count - old_count
    return number + shift, "git"


def find_line(lines, row):
    """Index of the mutant's line and a note, or (None, reason)."""
    number = int(row["line"])
    moved, how = moved_line(row["commit"], row["file"], number)
    if how == "git":
        index = moved - 1
        if index < len(lines) and lines[index].strip() == row["old"]:
            return index, "" if moved == number else "line moved from %d to %d" % (number, moved)
        return None, "line gone"
    if how:
        return None, how
    # without the draw commit, only a line whose text is unique is taken
    index = number - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index, ""
    matches = [position for position, text in enumerate(lines) if text.strip() == row["old"]]
    if len(matches) == 1:
        return matches[0], "line moved from %d to %d by its text" % (number, matches[0] + 1)
    if matches:
        return None, "line moved, and %d lines hold its text" % len(matches)
    return None, "line gone"


def apply_mutant(folder, row):
    """Returns (problem, note): problem ends the row as not judged."""
    path = os.path.join(folder, row["file"])
    if not os.path.isfile(path):
        return "file gone", ""
    if row["old"] == row["new"]:
        return "the new text equals the old text", ""
    with open(path) as handle:
        lines = handle.read().split("\n")
    index, note = find_line(lines, row)
    if index is None:
        return note, ""
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return None, note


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


def first_failure(text):
    """Where the run first failed: a TEST FAILED line, or the file, line and scope of an error."""
    lines = text.split("\n")
    for index, line in enumerate(lines):
        if line.startswith("TEST FAILED"):
            return re.sub(r"\s+", " ", line.strip())[:160]
        if RUN_ERROR.match(line):
            place = re.search(r"(\S+\.s?vh?):(\d+)", line)
            scope = re.search(r"Scope: (\S+)", " ".join(lines[index:index + 2]))
            where = "%s:%s" % (place.group(1), place.group(2)) if place else "an unnamed place"
            return "failure at %s%s" % (where, " in " + scope.group(1) if scope else "")
    return ""


def run_test(folder, test):
    """Returns (outcome, detail), outcome one of pass, fail, build-error, time-out, no-verdict."""
    code = shell(test.check, folder, os.path.join(folder, "build_check.log"))
    if code is None:
        return "time-out", "wall-clock time-out of %d s in the build check" % TIMEOUT
    if code != 0:
        return "build-error", "does not build"
    log = os.path.join(folder, "run.log")
    code = shell(test.run, folder, log)
    with open(log, errors="replace") as handle:
        text = handle.read()
    if code is None:
        return "time-out", "wall-clock time-out of %d s" % TIMEOUT
    if BUILD_ERROR.search(text):
        return "build-error", "build error in the run"
    failure = first_failure(text)
    if failure:
        return "fail", failure
    if code != 0:
        return "no-verdict", "the simulator exited %d without a failure message" % code
    if not re.search(r"^TEST PASSED( |$)", text, re.MULTILINE):
        return "no-verdict", "no TEST PASSED line and no failure message"
    return "pass", ""


def baseline(test):
    start = time.time()
    folder = make_copy("base_%s_%s" % (re.sub(r"[^\w.-]", "_", test.name), test.seed))
    outcome, detail = run_test(folder, test)
    return outcome, detail, time.time() - start


def judge(row, test, base):
    start = time.time()
    if test.problem:
        return "not judged", test.problem, 0.0
    if row["file"] not in test.sources:
        return "not judged", "the test's file lists do not read %s" % row["file"], 0.0
    if base[0] != "pass":
        return "not judged", "the test fails without the mutant (%s)" % base[1], 0.0
    folder = make_copy(row["id"])
    problem, note = apply_mutant(folder, row)
    if problem:
        return "not judged", problem, 0.0
    outcome, detail = run_test(folder, test)
    seconds = time.time() - start
    detail = "; ".join(part for part in (note, detail) if part)
    if outcome == "fail":
        return "killed", detail, seconds
    if outcome == "pass":
        return "survived", detail, seconds
    return "not judged", detail, seconds


# -----------------------------------------------------------------------------
# Equivalence of a survivor
# -----------------------------------------------------------------------------
def prove(row, test):
    """Compares the design with and without the mutant, registers matched by name.

    Returns 0 when every output and register is proved equal.
    """
    if test.problem:
        sys.exit("mutants: %s: %s" % (row["id"], test.problem))
    folder = make_copy(row["id"] + "_prove")
    problem, note = apply_mutant(folder, row)
    if problem:
        sys.exit("mutants: %s: %s" % (row["id"], problem))
    design = sorted(path for path in test.sources if path.startswith("rtl/"))
    script = []
    for side, base in (("gold", ROOT), ("gate", folder)):
        includes = " ".join("-I " + os.path.join(base, folder_name) for folder_name in test.includes)
        files = " ".join(os.path.join(base, path) for path in design)
        script += ["read_verilog -sv %s %s" % (includes, files),
                   "prep -flatten -top %s" % test.design,
                   "rename %s %s" % (test.design, side),
                   "design -stash %s" % side]
    script += ["design -copy-from gold -as gold gold",
               "design -copy-from gate -as gate gate",
               "async2sync",
               "equiv_make gold gate equiv",
               "hierarchy -top equiv",
               "equiv_simple -seq 2",
               "equiv_induct",
               "equiv_status -assert"]
    with open(os.path.join(folder, "prove.ys"), "w") as handle:
        handle.write("\n".join(script) + "\n")
    print("mutants: proving %s (%s of %s) equal to %s%s" % (
        row["id"], row["operator"], row["file"], test.design, "; " + note if note else ""))
    start = time.time()
    code = subprocess.run([YOSYS, "-ql", "prove.log", "prove.ys"], cwd=folder,
                          stdin=subprocess.DEVNULL).returncode
    seconds = time.time() - start
    with open(os.path.join(folder, "prove.log"), errors="replace") as handle:
        proved = "Equivalence successfully proven!" in handle.read()
    if code == 0 and proved:
        print("mutants: %s is equivalent: every output and register of %s proved equal in %d s" % (
            row["id"], test.design, round(seconds)))
        return 0
    print("mutants: %s not proved equal in %d s (%s)" % (
        row["id"], round(seconds), os.path.relpath(os.path.join(folder, "prove.log"), ROOT)))
    return 1


# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------
def rst_table(header, body):
    widths = [max(len(str(cells[column])) for cells in [header] + body) for column in range(len(header))]
    rule = "  ".join("=" * width for width in widths)
    lines = [rule, "  ".join(str(cell).ljust(width) for cell, width in zip(header, widths)).rstrip(), rule]
    for cells in body:
        lines.append("  ".join(str(cell).ljust(width) for cell, width in zip(cells, widths)).rstrip())
    lines.append(rule)
    return "\n".join(lines)


def literal(text):
    return "``%s``" % text if text else ""


def source_state():
    try:
        commit = subprocess.run(["git", "rev-parse", "--short", "HEAD"], cwd=ROOT, capture_output=True,
                                text=True, check=True).stdout.strip()
        changes = subprocess.run(["git", "status", "--porcelain", "--untracked-files=no"], cwd=ROOT,
                                 capture_output=True, text=True, check=True).stdout.strip()
    except (OSError, subprocess.CalledProcessError):
        return "unknown (no git history)"
    return commit + (" with local changes" if changes else "")


def write_results(path, table, rows, results, waivers, bases, seconds):
    units = sorted({row["unit"] for row in rows})
    summary = []
    for unit in units + ["all"]:
        picked = [result for row, result in zip(rows, results) if unit in (row["unit"], "all")]
        summary.append([unit, len(picked)] + [sum(1 for result in picked if result[0] == state)
                                              for state in ("killed", "survived", "waived", "not judged")])
    detail_rows = []
    for row, (result, detail, _seconds) in zip(rows, results):
        detail_rows.append([row["id"], row["unit"], row["class"], "%s:%s" % (row["file"], row["line"]),
                            row["operator"], row["test"], result, detail.replace("`", "'") or "-"])
    base_rows = [[test.name, test.seed, outcome, "%.1f" % base_seconds, detail or "-"]
                 for test, (outcome, detail, base_seconds) in bases]

    text = []
    text.append(".. Generated by dv/mutants/run.py from %s by make mutants. Do not edit." % table)
    text.append("")
    text.append("==============")
    text.append("Mutant Results")
    text.append("==============")
    text.append("")
    text.append("1. Summary")
    text.append("==========")
    text.append("")
    text.append("Every mutant of the table was applied to a copy of the sources and run")
    text.append("against its own test. A failing testbench (a check, an assertion or the")
    text.append("cycle watchdog) kills it. A build error, a wall-clock time-out of %d s or a" % TIMEOUT)
    text.append("run that ends without a verdict leaves it not judged. The run took %d s" % round(seconds))
    text.append("with %d jobs on a machine with %d processors, on the sources of commit" % (
        JOBS, os.cpu_count() or 0))
    text.append("%s." % source_state())
    text.append("")
    text.append("The results of each unit are given in the following table.")
    text.append("")
    text.append(rst_table(["Unit", "Drawn", "Killed", "Survived", "Waived", "Not judged"], summary))
    text.append("")
    text.append("2. Mutants")
    text.append("==========")
    text.append("")
    text.append("The result of every mutant is given in the following table, with the place")
    text.append("where the run of a killed one first failed.")
    text.append("")
    text.append(rst_table(["Id", "Unit", "Class", "Line", "Operator", "Test", "Result", "Detail"],
                          detail_rows))
    text.append("")
    text.append("3. Waivers")
    text.append("==========")
    text.append("")
    if waivers:
        text.append("The waived survivors and the reason for each are given in the following")
        text.append("table.")
        text.append("")
        text.append(rst_table(["Id", "Reason"], [[key, waivers[key]] for key in sorted(waivers)]))
    else:
        text.append("No mutant is waived.")
    text.append("")
    text.append("4. Tests Without Mutants")
    text.append("========================")
    text.append("")
    text.append("Each named test was first run on an unchanged copy, with the following")
    text.append("results. The seconds include the build.")
    text.append("")
    text.append(rst_table(["Test", "Seed", "Result", "Seconds", "Detail"], base_rows))
    text.append("")
    with open(path, "w") as handle:
        handle.write("\n".join(text))


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Runs every mutant of the table against its test.")
    parser.add_argument("table")
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    parser.add_argument("--results", default=None, help="results file, by default in MUTANT_DIR")
    parser.add_argument("--only", action="append", default=[], help="run only this mutant id")
    parser.add_argument("--prove", default=None, metavar="ID",
                        help="prove the design equal with and without this mutant instead")
    args = parser.parse_args()

    start = time.time()
    rows = read_table(args.table)
    waivers = read_waivers(args.waivers, rows)
    if args.only:
        unknown = sorted(set(args.only) - {row["id"] for row in rows})
        if unknown:
            sys.exit("mutants: no mutant %s in %s" % (" ".join(unknown), args.table))
        rows = [row for row in rows if row["id"] in args.only]
    unit_lines = read_unit_list(UNIT_LIST)
    top_tests = read_test_list(TEST_LIST)
    os.makedirs(WORK, exist_ok=True)

    if args.prove:
        chosen = [row for row in rows if row["id"] == args.prove]
        if not chosen:
            sys.exit("mutants: no mutant %s in %s" % (args.prove, args.table))
        sys.exit(prove(chosen[0], Test(chosen[0], unit_lines, top_tests)))

    tests = [Test(row, unit_lines, top_tests) for row in rows]
    distinct = {}
    for test in tests:
        if not test.problem:
            distinct.setdefault(test.key, test)
    with concurrent.futures.ThreadPoolExecutor(JOBS) as pool:
        keys = sorted(distinct)
        bases = dict(zip(keys, pool.map(lambda key: baseline(distinct[key]), keys)))
        results = list(pool.map(
            lambda pair: judge(pair[0], pair[1], bases.get(pair[1].key, ("pass", ""))), zip(rows, tests)))

    final = []
    for row, (result, detail, seconds) in zip(rows, results):
        if row["id"] in waivers:
            if result != "survived":
                sys.exit("mutants: %s is waived but %s" % (row["id"], result))
            result = "waived"
        final.append((result, detail, seconds))

    counts = {"killed": 0, "survived": 0, "waived": 0, "not judged": 0}
    report = os.path.join(WORK, "report.tsv")
    with open(report, "w") as handle:
        handle.write("id\tunit\tclass\toperator\ttest\tseed\tresult\tseconds\tdetail\n")
        for row, (result, detail, seconds) in zip(rows, final):
            counts[result] += 1
            print("%-10s  %-4s  %-7s  %-7s  %-16s  %-28s  %5.1f s  %s" % (
                result, row["id"], row["unit"], row["class"], row["operator"], row["test"], seconds, detail))
            handle.write("\t".join([row["id"], row["unit"], row["class"], row["operator"], row["test"],
                                    row["seed"], result, "%.1f" % seconds, detail]) + "\n")
    seconds = time.time() - start
    results_path = args.results or os.path.join(WORK, "results.rst")
    write_results(results_path, args.table, rows, final, waivers,
                  [(distinct[key], bases[key]) for key in sorted(bases)], seconds)
    print("mutants: %d killed, %d survived, %d waived, %d not judged in %d s (%s)" % (
        counts["killed"], counts["survived"], counts["waived"], counts["not judged"], round(seconds),
        os.path.relpath(results_path, ROOT)))
    sys.exit(0 if counts["survived"] == 0 and counts["not judged"] == 0 else 1)


if __name__ == "__main__":
    main()

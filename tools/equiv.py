#!/usr/bin/env python3
# =============================================================================
# equiv.py : eqcheck run of a netlist against the RTL
# =============================================================================
"""eqcheck run of a netlist against the RTL"""

import argparse
import json
import os
import shutil
import subprocess
import sys
import time

# Kinds of reference findings that ask for golden_x: dont_care, which this
# job does not set
FREE_VALUE_KINDS = ("x", "z", "undriven", "full_case", "parallel_case")

# Exit codes of eqcheck
EXIT_MEANING = {
    0: "equivalent",
    1: "not equivalent",
    2: "no answer",
    3: "the netlist is refused",
    4: "the job, a library or the reference is refused",
    5: "the checker could not run",
}

# Time given to eqcheck past its own budget before it is stopped
GRACE_S = 300


def fail(message):
    print(f"equiv: {message}")
    sys.exit(1)


def quoted_list(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


# -----------------------------------------------------------------------------
# Reference
# -----------------------------------------------------------------------------
def write_reference(args, in_dir):
    command = [args.ref_exe, "ref", "--top", args.top, "--blackbox", args.macro,
               "-o", os.path.join(in_dir, "ref.v"),
               "--findings", os.path.join(in_dir, "ref.findings"),
               "--threads", str(args.threads),
               "-f", args.flist, args.macro_model]
    print(" ".join(command))
    with open(os.path.join(args.dir, "ref.log"), "w") as log:
        result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        fail(f"the reference was not written (exit code {result.returncode}, see {args.dir}/ref.log)")
    for name in ("ref.v", "ref.findings"):
        if not os.path.isfile(os.path.join(in_dir, name)):
            fail(f"the reference run left no {name}")

    kinds = {}
    with open(os.path.join(in_dir, "ref.findings")) as findings:
        for line in findings:
            words = line.split()
            if words:
                kinds[words[0]] = kinds.get(words[0], 0) + 1
    if "stop" in kinds:
        fail("the reference run stopped (kind stop in ref.findings)")
    free = {kind: kinds[kind] for kind in FREE_VALUE_KINDS if kind in kinds}
    if free:
        fail(f"the reference leaves values free ({free}), which the job does not allow for")
    print("equiv: reference findings " + ", ".join(f"{kind} {count}" for kind, count in sorted(kinds.items())))


# -----------------------------------------------------------------------------
# Clock and clear trees
# -----------------------------------------------------------------------------
# Every clock, clear and preset pin must be reached from its source through
# buffers and inverters alone, so that the netlist adds no pulse to them.
def check_control_trees(args):
    script = os.path.join(os.path.dirname(os.path.abspath(__file__)), "control_tree.py")
    command = [sys.executable, script, args.netlist, "--top", args.top, "--macro", args.macro]
    print(" ".join(command))
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    sys.stdout.write(result.stdout)
    with open(os.path.join(args.dir, "control_tree.txt"), "w") as report:
        report.write(result.stdout)
    if result.returncode != 0:
        fail("a clock or clear pin is reached through logic")


# -----------------------------------------------------------------------------
# Job
# -----------------------------------------------------------------------------
def write_job(args, hints):
    lines = [
        "input_paths:",
        "  - in/ref.v",
        "  - in/net.v",
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        f"liberty_files: {quoted_list(args.libs)}",
        "mode: replace",
        "golden_x: free",
        "coarse_cells: true",
        f"clock: {quoted_list(args.clocks)}",
        # The control rule ends in no answer, because it finds no partner of
        # its own for the second flop of the reset synchronizer. The rule is
        # off, and check_control_trees above takes its place.
        "control_rule: off",
        "report_json: 'report.json'",
        "log_file: 'eqcheck.log'",
        f"threads: {args.threads}",
        f"budget_wall_s: {args.budget}",
    ]
    if hints:
        lines.append(f"hints: {quoted_list(hints)}")
    if args.ignored_cells:
        lines.append(f"ignored_cells: {quoted_list(args.ignored_cells)}")
    with open(os.path.join(args.dir, "job.yaml"), "w") as job:
        job.write("\n".join(lines) + "\n")


# -----------------------------------------------------------------------------
# Run and verdict
# -----------------------------------------------------------------------------
def run_checker(args):
    command = [args.exe, "--config", "job.yaml"]
    print(f"(cd {args.dir} && {' '.join(command)})")
    start = time.time()
    with open(os.path.join(args.dir, "eqcheck.out"), "w") as out:
        try:
            result = subprocess.run(command, cwd=args.dir, stdout=out, stderr=subprocess.STDOUT,
                                    timeout=args.budget + GRACE_S)
            code = result.returncode
        except subprocess.TimeoutExpired:
            code = None
    return code, time.time() - start


# Exit code 2 is no answer and can hide a real fault, so only 0 passes.
def judge(args, code, seconds):
    if code is None:
        fail(f"wall-clock time-out after {seconds:.0f} s (budget {args.budget} s)")
    report_path = os.path.join(args.dir, "report.json")
    try:
        with open(report_path) as handle:
            report = json.load(handle)
        verdict = report["verdict"]
        counted = report["counted"]
        compared = report["comparison"]["compare_points_compared"]
        reasons = [reason.get("code", "") for reason in report.get("reasons", [])]
        rss = report["resources"]["peak_rss_mb"]
    except (OSError, ValueError, KeyError, TypeError) as error:
        fail(f"report {report_path} is missing or unreadable ({error}); exit code {code}")

    print(f"equiv: verdict {verdict}, exit code {code} ({EXIT_MEANING.get(code, 'unknown')}), "
          f"{seconds:.0f} s, peak memory {rss} MB")
    print(f"equiv: {compared} points compared, {counted['outputs_compared']} outputs, "
          f"{counted['box_pins_compared']} macro pins")
    with open(os.path.join(args.dir, "eqcheck.out")) as out:
        for line in out:
            if "Verdict:" in line:
                print("equiv: " + line.split("Verdict:", 1)[1].strip())
    if code != 0 or verdict != "EQUIVALENT":
        if reasons:
            print("equiv: reasons " + ", ".join(reasons))
        fail(f"not proved, see {args.dir}/eqcheck.log")
    if counted["box_pins_compared"] == 0:
        fail("no macro pin was compared")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--hints", default="")
    parser.add_argument("--top", required=True)
    parser.add_argument("--flist", required=True)
    parser.add_argument("--macro", required=True)
    parser.add_argument("--macro-model", required=True)
    parser.add_argument("--libs", nargs="+", required=True)
    parser.add_argument("--clocks", nargs="+", required=True)
    parser.add_argument("--ignored-cells", nargs="*", default=[])
    parser.add_argument("--threads", type=int, default=4)
    parser.add_argument("--budget", type=int, default=3600)
    parser.add_argument("--exe", default="eqcheck")
    parser.add_argument("--ref-exe", default="gatesyn")
    args = parser.parse_args()

    # eqcheck refuses paths through links and inputs in its own folder
    args.dir = os.path.realpath(args.dir)
    for exe in (args.exe, args.ref_exe):
        if shutil.which(exe) is None:
            fail(f"missing tool: {exe}")
    in_dir = os.path.join(args.dir, "in")
    if not os.path.isfile(args.netlist):
        fail(f"netlist {args.netlist} is missing")
    if args.hints and not os.path.isdir(args.hints):
        fail(f"hint folder {args.hints} is missing")
    for path in args.libs + [args.flist, args.macro_model]:
        if not os.path.isfile(path):
            fail(f"input {path} is missing")
    shutil.rmtree(args.dir, ignore_errors=True)
    os.makedirs(in_dir)

    check_control_trees(args)
    write_reference(args, in_dir)
    shutil.copyfile(args.netlist, os.path.join(in_dir, "net.v"))
    hints = []
    if args.hints:
        shutil.copytree(args.hints, os.path.join(in_dir, "hints"))
        hints = ["in/hints"]
    write_job(args, hints)

    code, seconds = run_checker(args)
    judge(args, code, seconds)
    print(f"equiv: {args.netlist} is equivalent to the RTL")


if __name__ == "__main__":
    main()

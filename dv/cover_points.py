#!/usr/bin/env python3
# =============================================================================
# cover_points.py : test-plan cover points from Verilator coverage files
# =============================================================================
"""Sums the hits of every cover property of the bound cover checkers over the
coverage files of a run list, writes a table of them and checks them against
the cover-point section of the test plan.

The target fails when a coverage file is missing, empty or holds a line that
is not understood, when a point of the data is not in the plan or a point of
the plan is not in the data, when a listed point has no hit and is not listed
as unreachable, and when a point listed as unreachable is hit.
"""

import argparse
import os
import re
import sys

# Cover properties come from files of this name
CHECKER_FILE_RE = re.compile(r"(^|/)nas_\w+_cov\.sv$")

# One counter of a coverage file
RECORD_RE = re.compile(r"^C '(.*)' (\d+)$")

# Test plan: section heading, subsection of unreachable points, table rows
SECTION_TITLE = "Cover points"
UNREACHABLE_TITLE = "Unreachable points"
ROW_RE = re.compile(r"^``(c_\w+)``(\s+(\S.*))?$")

# Tests named in the table, at most this many per point
EXAMPLE_TESTS = 3


def fail(message):
    print(f"coverage: {message}", file=sys.stderr)
    sys.exit(1)


# -----------------------------------------------------------------------------
# Coverage files
# -----------------------------------------------------------------------------
def read_points(path):
    """Hits per cover point of one coverage file."""
    if not os.path.isfile(path) or os.path.getsize(path) == 0:
        fail(f"{path} is missing or empty")
    points = {}
    with open(path, encoding="latin-1") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if line.startswith("#") or not line.strip():
                continue
            match = RECORD_RE.match(line)
            if not match:
                fail(f"{path}:{number}: unparsed line: {line[:80]!r}")
            fields = {}
            for field in match.group(1).split("\x01"):
                if not field:
                    continue
                key, sep, value = field.partition("\x02")
                if not sep:
                    fail(f"{path}:{number}: unparsed field {field!r}")
                fields[key] = value
            if fields.get("t") != "user" or not CHECKER_FILE_RE.search(fields.get("f", "")):
                continue
            name = fields.get("o", "")
            if not name.startswith("c_"):
                fail(f"{path}:{number}: cover point without a c_ name: {name!r}")
            points[name] = points.get(name, 0) + int(match.group(2))
    if not points:
        fail(f"{path} holds no cover point of the bound checkers")
    return points


# -----------------------------------------------------------------------------
# Test plan
# -----------------------------------------------------------------------------
def read_plan(path):
    """Listed points and unreachable points with their reasons."""
    if not os.path.isfile(path):
        fail(f"test plan {path} is missing")
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()

    def heading(index, title, rule):
        return (index + 1 < len(lines) and re.match(r"^(\d+(\.\d+)*\.? )?" + re.escape(title) + "$",
                                                     lines[index]) and
                set(lines[index + 1]) == {rule})

    start = next((i for i in range(len(lines)) if heading(i, SECTION_TITLE, "=")), None)
    if start is None:
        fail(f"{path} has no section '{SECTION_TITLE}'")
    end = next((i for i in range(start + 2, len(lines)) if i + 1 < len(lines) and
                lines[i] and set(lines[i + 1]) == {"="} and len(lines[i + 1]) >= len(lines[i])),
               len(lines))

    listed = []
    unreachable = {}
    in_unreachable = False
    for index in range(start, end):
        if heading(index, UNREACHABLE_TITLE, "-"):
            in_unreachable = True
            continue
        match = ROW_RE.match(lines[index])
        if not match:
            continue
        name, text = match.group(1), (match.group(3) or "").strip()
        if in_unreachable:
            if not text:
                fail(f"{path}:{index + 1}: unreachable point {name} gives no reason")
            unreachable[name] = text
        else:
            listed.append(name)
    if not listed:
        fail(f"{path}: section '{SECTION_TITLE}' lists no point")
    duplicates = sorted({name for name in listed if listed.count(name) > 1})
    if duplicates:
        fail(f"{path}: points listed twice: {', '.join(duplicates)}")
    return listed, unreachable


# -----------------------------------------------------------------------------
# Table and verdict
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--plan", required=True, help="test plan with the cover-point section")
    parser.add_argument("--table", required=True, help="table of points and hits to write")
    parser.add_argument("runs", nargs="+", help="coverage files, named TEST.SEED.dat")
    args = parser.parse_args()

    hits = {}
    tests = {}
    for path in args.runs:
        run = os.path.basename(path)[:-len(".dat")] if path.endswith(".dat") else path
        for name, count in read_points(path).items():
            hits[name] = hits.get(name, 0) + count
            if count:
                tests.setdefault(name, []).append(run)

    listed, unreachable = read_plan(args.plan)
    problems = []
    for name in sorted(set(unreachable) - set(listed)):
        problems.append(f"{name} is listed as unreachable but not in the point table")

    rows = []
    for name in listed + sorted(set(hits) - set(listed)):
        count = hits.get(name)
        runs = tests.get(name, [])
        if name not in listed:
            status = "not in the test plan"
        elif count is None:
            status = "not collected"
        elif name in unreachable:
            status = "unreachable" if count == 0 else "listed unreachable but hit"
        else:
            status = "hit" if count else "not hit"
        if status not in ("hit", "unreachable"):
            problems.append(f"{name}: {status}")
        examples = " ".join(sorted(runs)[:EXAMPLE_TESTS])
        rows.append((name, "-" if count is None else str(count), str(len(runs)), status, examples))

    with open(args.table, "w", encoding="utf-8") as handle:
        handle.write(f"{'Point':<34}  {'Hits':>10}  {'Runs':>4}  {'Status':<26}  Runs that hit it\n")
        for name, count, runs, status, examples in rows:
            handle.write(f"{name:<34}  {count:>10}  {runs:>4}  {status:<26}  {examples}\n")

    reached = sum(1 for row in rows if row[3] == "hit")
    print(f"coverage: cover points {reached} of {len(listed)} hit, "
          f"{len(unreachable)} listed as unreachable, from {len(args.runs)} runs "
          f"(table in {args.table})")
    for problem in problems:
        print(f"coverage: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# =============================================================================
# draw.py : draws one-line RTL mutants into mutants.tsv
# =============================================================================

import argparse
import fnmatch
import glob
import hashlib
import os
import re
import secrets
import subprocess
import sys
import tempfile

# -----------------------------------------------------------------------------
# Fixed lists
# -----------------------------------------------------------------------------
OPERATORS = [
    "invert-condition",
    "swap-and-or",
    "swap-eq-ne",
    "swap-lt-le",
    "off-by-one",
    "stuck-at-0",
    "stuck-at-1",
]

WRAPPERS = ["nas_lsu.v", "nas_*ram*.v", "nas_*sync*.v", "nas_*clkgate*.v", "nas_*icg*.v"]

COLUMNS = ["id", "file", "line", "old", "new", "operator", "test", "seed", "unit", "class"]

CONTROL_NAME = re.compile(
    r"valid|vld|ready|rdy|state|fsm|enable|grant|gnt|stall|flush|full|empty|busy|"
    r"live|kill|take|commit|ptr|head|tail|count|cnt|credit|done|pending|wait|trap|"
    r"free|turn|replay|drain|"
    r"(^|_)(en|req|ack|push|pop|run)(_|$)"
)
RESET_NAME = re.compile(r"rst|reset")
SKIP_START = re.compile(
    r"^(module|endmodule|input|output|inout|wire|reg|integer|genvar|localparam|parameter|"
    r"function|endfunction|task|endtask|`|end\b|begin\b|else\s*(begin)?\s*$|endcase|endgenerate|"
    r"generate|default\s*:|always|initial|\)|\()"
)
IDENT = re.compile(r"[A-Za-z_][A-Za-z0-9_$]*")
CONSTANT = re.compile(r"^\s*(\d*'[dDhHbB][0-9a-fA-F_xXzZ]+|\d+|[A-Z][A-Z0-9_]*|\{[^{}]*\{\s*\d*'[bB][01]\s*\}\s*\})\s*$")


# -----------------------------------------------------------------------------
# Source reading
# -----------------------------------------------------------------------------
def strip_comments(lines):
    """Yields (number, code) with comments blanked, keeping line numbers."""
    in_block = False
    for number, text in enumerate(lines, start=1):
        code = ""
        position = 0
        while position < len(text):
            if in_block:
                end = text.find("*/", position)
                if end < 0:
                    position = len(text)
                else:
                    in_block = False
                    position = end + 2
                continue
            line_comment = text.find("//", position)
            block_comment = text.find("/*", position)
            if line_comment >= 0 and (block_comment < 0 or line_comment < block_comment):
                code += text[position:line_comment]
                break
            if block_comment >= 0:
                code += text[position:block_comment]
                in_block = True
                position = block_comment + 2
                continue
            code += text[position:]
            break
        yield number, code.rstrip("\n")


def declared_names(lines):
    """Nets and variables of the file, so a generate condition can be told apart."""
    names = set()
    pattern = re.compile(r"^\s*(input|output|inout|wire|reg|logic|integer)\b([^;]*)")
    for text in lines:
        match = pattern.match(text)
        if match:
            body = re.sub(r"\[[^\]]*\]", " ", match.group(2)).split("=")[0]
            names.update(name for name in IDENT.findall(body)
                         if name not in ("wire", "reg", "logic", "signed"))
    return names


def reset_branch_lines(numbered_code):
    """Numbers of the lines inside an if (!rst_n) begin ... end branch."""
    inside = set()
    depth = 0
    for number, code in numbered_code:
        tokens = re.findall(r"\b(begin|end)\b", code)
        if depth > 0:
            # the line that closes the branch may open the else branch
            for token in tokens:
                depth += 1 if token == "begin" else -1
                if depth == 0:
                    break
            if depth > 0:
                inside.add(number)
            continue
        match = re.match(r"^\s*(end\s+else\s+|else\s+)?if\s*\(([^)]*)\)\s*begin\b", code)
        if match and IDENT.findall(match.group(2)) and \
                all(RESET_NAME.search(name) for name in IDENT.findall(match.group(2))):
            depth = 1
    return inside


def multi_bit_names(lines):
    """Names declared with a range, so a stuck-at-1 would not be one bit."""
    names = set()
    pattern = re.compile(r"^\s*(input|output|wire|reg)\b[^;\[]*\[[^\]]+\]\s*([A-Za-z_][A-Za-z0-9_]*)")
    for text in lines:
        match = pattern.match(text)
        if match:
            names.add(match.group(2))
    return names


# -----------------------------------------------------------------------------
# Expression part of a statement
# -----------------------------------------------------------------------------
def matching_paren(code, open_index):
    depth = 0
    for index in range(open_index, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def statement_parts(code):
    """Returns (kind, lhs, expression start, expression end) or None."""
    stripped = code.strip()
    match = re.match(r"^\s*(end\s+else\s+|else\s+)?if\s*\(", code)
    if match:
        open_index = code.index("(", match.start() + len(match.group(0)) - 1)
        close_index = matching_paren(code, open_index)
        if close_index < 0:
            return None
        return ("if", None, open_index + 1, close_index)
    match = re.match(r"^\s*case[zx]?\s*\(", code)
    if match:
        open_index = code.index("(", match.end() - 1)
        close_index = matching_paren(code, open_index)
        if close_index < 0:
            return None
        return ("case", None, open_index + 1, close_index)
    if not stripped.endswith(";"):
        return None
    match = re.match(r"^\s*assign\s+([^=]+?)\s*=(?!=)", code)
    if match:
        return ("assign", match.group(1), match.end(), code.rindex(";"))
    match = re.match(r"^\s*([A-Za-z_][\w\[\]:+\-\s.]*?)\s*(<=|=)(?!=)", code)
    if match and not SKIP_START.match(stripped):
        return ("assign", match.group(1), match.end(), code.rindex(";"))
    return None


# -----------------------------------------------------------------------------
# Operators
# -----------------------------------------------------------------------------
def first_sub(pattern, replace, code, start, end):
    region = code[start:end]
    match = re.search(pattern, region)
    if not match:
        return None
    new_region = region[: match.start()] + replace(match) + region[match.end():]
    return code[:start] + new_region + code[end:]


def outside_brackets(region, position):
    return region[:position].count("[") == region[:position].count("]")


def off_by_one(code, start, end):
    """Sized literals first; a bare integer only where no replication is near."""
    region = code[start:end]
    sized = list(re.finditer(r"(\d+)'([dDhHbB])([0-9a-fA-F_]+)", region))
    bare = [] if "{" in region else list(re.finditer(r"(?<![\w'.$])(\d+)(?![\w'.])", region))
    for match in sized + bare:
        if not outside_brackets(region, match.start()):
            continue
        if len(match.groups()) == 3:
            width = int(match.group(1))
            base = {"d": 10, "h": 16, "b": 2}[match.group(2).lower()]
            value = int(match.group(3).replace("_", ""), base)
            new_value = value + 1 if value + 1 < (1 << width) else value - 1
            digits = {10: "{:d}", 16: "{:x}", 2: "{:b}"}[base].format(new_value)
            text = "%d'%s%s" % (width, match.group(2), digits)
        else:
            text = str(int(match.group(1)) + 1)
        new_region = region[: match.start()] + text + region[match.end():]
        return code[:start] + new_region + code[end:]
    return None


def apply_operator(operator, code, parts, control, wide_names):
    kind, lhs, start, end = parts
    if operator == "invert-condition":
        if kind != "if":
            return None
        return code[:start] + "!(" + code[start:end] + ")" + code[end:]
    if operator == "swap-and-or":
        return first_sub(r"&&|\|\|", lambda m: "||" if m.group(0) == "&&" else "&&", code, start, end)
    if operator == "swap-eq-ne":
        return first_sub(r"(?<![=!<>])(==|!=)(?!=)", lambda m: "!=" if m.group(0) == "==" else "==", code, start, end)
    if operator == "swap-lt-le":
        swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
        return first_sub(r"(?<![<>=!-])(<=|>=|<|>)(?![<>=])", lambda m: swap[m.group(0)], code, start, end)
    if operator == "off-by-one":
        if kind == "case":
            return None
        return off_by_one(code, start, end)
    if operator in ("stuck-at-0", "stuck-at-1"):
        if kind != "assign" or not control:
            return None
        target = IDENT.match(lhs.strip())
        if not target or lhs.strip() != target.group(0):
            return None
        if operator == "stuck-at-1" and target.group(0) in wide_names:
            return None
        if CONSTANT.match(code[start:end]):
            return None
        value = "1'b0" if operator == "stuck-at-0" else "1'b1"
        return code[:start] + " " + value + code[end:]
    raise ValueError(operator)


# -----------------------------------------------------------------------------
# Candidates
# -----------------------------------------------------------------------------
def unit_of(path):
    name = os.path.basename(path)[: -len(".v")]
    tokens = name.split("_")
    # the cache's units are nas_dc_<unit>
    if len(tokens) > 2 and tokens[1] == "dc":
        return "dc_" + tokens[2]
    return tokens[1] if len(tokens) > 1 else name


def candidates(rtl_dir, excludes):
    files = sorted(glob.glob(os.path.join(rtl_dir, "nas_*.v")))
    kept, dropped = [], []
    for path in files:
        name = os.path.basename(path)
        if any(fnmatch.fnmatch(name, pattern) for pattern in excludes):
            dropped.append(path)
        else:
            kept.append(path)
    rows = []
    for path in kept:
        with open(path) as handle:
            lines = handle.read().split("\n")
        wide_names = multi_bit_names(lines)
        signals = declared_names(lines)
        numbered_code = list(strip_comments(lines))
        in_reset = reset_branch_lines(numbered_code)
        for number, code in numbered_code:
            text = lines[number - 1]
            if "\t" in text or not code.strip() or code.strip() != text.strip():
                continue
            # the reset branch is left out: its mutants only break reset
            if number in in_reset:
                continue
            parts = statement_parts(code)
            if parts is None:
                continue
            condition = IDENT.findall(code[parts[2]:parts[3]])
            if parts[0] == "if" and condition and all(RESET_NAME.search(name) for name in condition):
                continue
            # a generate condition reads parameters only and is fixed at elaboration
            if parts[0] in ("if", "case") and not any(name in signals for name in condition):
                continue
            names = IDENT.findall(code)
            control = parts[0] in ("if", "case", "assign") and any(CONTROL_NAME.search(name) for name in names)
            operators = [op for op in OPERATORS if apply_operator(op, code, parts, control, wide_names)]
            if operators:
                rows.append((unit_of(path), "control" if control else "data", path, number, text))
    return rows, dropped


# -----------------------------------------------------------------------------
# Draw
# -----------------------------------------------------------------------------
def random_source(seed, size=1 << 20):
    handle = tempfile.NamedTemporaryFile(prefix="mutant_draw_", delete=False)
    block = hashlib.sha256(seed.encode()).digest()
    written = 0
    while written < size:
        handle.write(block)
        written += len(block)
        block = hashlib.sha256(block).digest()
    handle.close()
    return handle.name


def shuffle_once(rows, seed):
    source = random_source(seed)
    try:
        lines = ["%d" % index for index in range(len(rows))]
        result = subprocess.run(
            ["shuf", "--random-source=" + source],
            input="\n".join(lines) + "\n",
            capture_output=True,
            text=True,
            check=True,
        )
    finally:
        os.unlink(source)
    return [rows[int(index)] for index in result.stdout.split()]


def quotas(available, count, control_count):
    """Spreads count over the units, control_count of them in control logic.

    available maps (unit, class) to the number of candidate lines.
    """
    units = sorted({unit for unit, _cls in available})
    size = {unit: available.get((unit, "control"), 0) + available.get((unit, "data"), 0) for unit in units}
    total = {unit: 0 for unit in units}
    # one line at a time to the unit with the fewest drawn that still has lines
    for _ in range(count):
        open_units = [unit for unit in units if total[unit] < size[unit]]
        if not open_units:
            break
        unit = min(open_units, key=lambda name: (total[name], -size[name], name))
        total[unit] += 1
    need = {}
    for unit in units:
        control = min(available.get((unit, "control"), 0), (total[unit] + 1) // 2)
        data = min(available.get((unit, "data"), 0), total[unit] - control)
        control = total[unit] - data
        need[(unit, "control")], need[(unit, "data")] = control, data
    # move lines between the classes inside units until half are control
    for _ in range(count):
        control_sum = sum(need[(unit, "control")] for unit in units)
        if control_sum == control_count:
            break
        source, target = ("data", "control") if control_sum < control_count else ("control", "data")
        movable = [unit for unit in units
                   if need[(unit, source)] > 0 and need[(unit, target)] < available.get((unit, target), 0)]
        if not movable:
            break
        unit = max(movable, key=lambda name: (need[(name, source)], name))
        need[(unit, source)] -= 1
        need[(unit, target)] += 1
    return need


def pick(order, count, control_count, taken):
    available = {}
    order = [row for row in order if (row[2], row[3]) not in taken]
    for unit, cls, _path, _number, _text in order:
        available[(unit, cls)] = available.get((unit, cls), 0) + 1
    need = quotas(available, count, control_count)
    chosen = []
    for row in order:
        key = (row[0], row[1])
        if need.get(key, 0) > 0:
            chosen.append(row)
            need[key] -= 1
    return chosen


# -----------------------------------------------------------------------------
# Tests for each unit
# -----------------------------------------------------------------------------
def read_tests(path):
    tests = []
    if os.path.exists(path):
        with open(path) as handle:
            for text in handle:
                fields = text.split()
                if fields and not fields[0].startswith("#") and len(fields) >= 2:
                    tests.append((fields[0], fields[1]))
    return tests


def read_unit_tests(path):
    """Unit test lines as (top, name) with name unit:TOP:TEST:SEED."""
    tests = []
    if os.path.exists(path):
        with open(path) as handle:
            for text in handle:
                fields = text.split()
                if len(fields) == 4 and not fields[0].startswith("#"):
                    top, _list, test, seed = fields
                    tests.append((top, "unit:%s:%s:%s" % (top, test, seed)))
    return tests


def test_for(unit, tests, unit_tests, overrides, default_test):
    """The unit's own smoke test first, then a top-level test named after it."""
    if unit in overrides:
        name = overrides[unit]
    else:
        name = next((test for top, test in unit_tests if top == "tb_nas_" + unit), None)
        if name is None:
            name = next((test for test, _seed in tests if unit in test.split("_")), default_test)
    if name is None:
        sys.exit("draw: no test for unit %s; give --test %s=NAME or --default-test" % (unit, unit))
    if name.startswith("unit:"):
        fields = name.split(":")
        if len(fields) != 4 or (fields[1], name) not in unit_tests:
            sys.exit("draw: %s is not a line of the unit test list" % name)
        return name, fields[3]
    seed = next((seed for test, seed in tests if test == name), "1")
    return name, seed


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
def read_table(path):
    rows = []
    with open(path) as handle:
        for text in handle:
            if text.startswith("#") or not text.strip():
                continue
            fields = text.rstrip("\n").split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


HEADER = """\
# =============================================================================
# mutants.tsv : deliberate test bugs for make mutants
# =============================================================================
#
# Generated by dv/mutants/draw.py. These rows are deliberate test bugs. make
# mutants applies each one to a copy of the sources under build/mutants and
# runs the named test there. They are never applied to the product, and rtl/
# never holds one. A test of the form unit:TOP:TEST:SEED is a line of the unit
# test list dv/unit/units.txt, any other name a line of dv/tests.txt.
#
# A failing testbench kills the mutant (a check, an assertion or the cycle
# watchdog), while a build error or a wall-clock time-out does not. Later
# draws only add rows, and a row is removed only when it does not build or its
# line is gone.
"""


def source_commit(rtl_dir):
    """Commit of the drawn sources, marked when rtl/ differs from it."""
    try:
        commit = subprocess.run(["git", "rev-parse", "--short", "HEAD"], capture_output=True,
                                text=True, check=True).stdout.strip()
        dirty = subprocess.run(["git", "status", "--porcelain", "--", rtl_dir], capture_output=True,
                               text=True, check=True).stdout.strip()
    except (OSError, subprocess.CalledProcessError):
        return "unknown"
    return commit + (" with local changes" if dirty else "")


def main():
    parser = argparse.ArgumentParser(description="Draws one-line RTL mutants.")
    parser.add_argument("--rtl-dir", default="rtl")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--tests", default="dv/tests.txt")
    parser.add_argument("--unit-tests", default="dv/unit/units.txt")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--add", action="store_true", help="append to an existing table")
    parser.add_argument("--seed", default=None, help="seed of shuf's random source")
    parser.add_argument("--exclude", action="append", default=[], help="file pattern to leave out")
    parser.add_argument("--test", action="append", default=[], help="UNIT=TEST")
    parser.add_argument("--default-test", default=None)
    args = parser.parse_args()

    if os.path.exists(args.table) and not args.add:
        sys.exit("draw: %s exists; later draws only add rows (--add)" % args.table)
    seed = args.seed or secrets.token_hex(8)
    overrides = dict(item.split("=", 1) for item in args.test)
    tests = read_tests(args.tests)
    unit_tests = read_unit_tests(args.unit_tests)
    existing = read_table(args.table) if os.path.exists(args.table) else []
    taken = {(row["file"], int(row["line"])) for row in existing}
    next_id = 1 + max((int(row["id"][1:]) for row in existing), default=0)

    rows, dropped = candidates(args.rtl_dir, WRAPPERS + args.exclude)
    if not rows:
        sys.exit("draw: no mutable line in %s" % args.rtl_dir)
    order = shuffle_once(rows, seed)
    control_count = args.count // 2
    chosen = pick(order, args.count, control_count, taken)
    if len(chosen) < args.count:
        sys.exit("draw: only %d lines could be drawn of %d" % (len(chosen), args.count))

    out = []
    for index, (unit, cls, path, number, text) in enumerate(chosen):
        code = dict(strip_comments([text]))[1]
        parts = statement_parts(code)
        with open(path) as handle:
            wide_names = multi_bit_names(handle.read().split("\n"))
        control = cls == "control"
        mutant_id = next_id + index
        rotation = OPERATORS[mutant_id % len(OPERATORS):] + OPERATORS[: mutant_id % len(OPERATORS)]
        for operator in rotation:
            new = apply_operator(operator, code, parts, control, wide_names)
            if new is not None and new != code:
                break
        test, test_seed = test_for(unit, tests, unit_tests, overrides, args.default_test)
        out.append(
            ["m%02d" % mutant_id, path, str(number), text.strip(), new.strip(), operator, test, test_seed, unit, cls]
        )

    with open(args.table, "a") as handle:
        if not existing:
            handle.write(HEADER)
        handle.write("# Draw with seed %s at commit %s from %s, leaving out %s\n" % (
            seed, source_commit(args.rtl_dir), " ".join(sorted({row[2] for row in rows})),
            " ".join(dropped) or "no file"))
        if not existing:
            handle.write("\t".join(COLUMNS) + "\n")
        for row in out:
            handle.write("\t".join(row) + "\n")

    units = {}
    for row in out:
        units.setdefault(row[8], [0, 0])[row[9] == "data"] += 1
    for unit in sorted(units):
        print("draw: %-10s %2d control, %2d data" % (unit, units[unit][0], units[unit][1]))
    print("draw: %d rows added to %s (seed %s)" % (len(out), args.table, seed))


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
# =============================================================================
# synth_summary.py : figures of one gatesyn run, by unit
# =============================================================================
"""Usage: synth_summary.py REPORT_DIR TOP SECONDS > summary.txt

Exits 1 when a report, a section or a figure cannot be read."""

import os
import re
import sys

SEQUENTIAL_CELL = re.compile(r"^(DFF|ASYNC_DFF|SDF|DHL|DLL)")
NETLIST_INSTANCE = re.compile(r"^  (\S+) (\\\S+ |\S+) \($")


class ReportError(Exception):
    pass


def read(report_dir, name):
    path = os.path.join(report_dir, name)
    if not os.path.isfile(path) or os.path.getsize(path) == 0:
        raise ReportError(f"{name}: missing or empty")
    with open(path, encoding="utf-8") as handle:
        return handle.read()


def figure(pattern, text, where):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        raise ReportError(f"{where}: no line matches {pattern!r}")
    return match.group(1)


# -----------------------------------------------------------------------------
# Units: instances of the top and the module that each one holds
# -----------------------------------------------------------------------------
def unit_name(module):
    return re.sub(r"(__[0-9a-f]+)?(\$\d+)?$", "", module)


def top_instances(netlist_path, top):
    instances = {}
    in_top = False
    with open(netlist_path, encoding="utf-8") as handle:
        for line in handle:
            if line.startswith(f"module {top}("):
                in_top = True
            elif in_top and line.startswith("endmodule"):
                break
            elif in_top:
                match = NETLIST_INSTANCE.match(line)
                if match and not match.group(1).endswith("_ASAP7_75t_R"):
                    instances[match.group(2).lstrip("\\").strip()] = match.group(1)
    if not in_top:
        raise ReportError(f"netlist: module {top} not found")
    if not instances:
        raise ReportError(f"netlist: module {top} holds no kept unit")
    return instances


# -----------------------------------------------------------------------------
# Cells, area and flops of each module
# -----------------------------------------------------------------------------
def module_usage(text):
    usage = {}
    for section in re.split(r"^=== ", text, flags=re.MULTILINE)[1:]:
        name, _, body = section.partition(" ===")
        cells, area = figure(r"^\s+(\d+\s+[\d.]+) cells$", body, f"cell usage of {name}").split()
        flops = 0
        macros = 0
        for count, _, cell in re.findall(r"^\s+(\d+)\s+([\d.]+)\s{3}(\S+)$", body, re.MULTILINE):
            if SEQUENTIAL_CELL.match(cell):
                flops += int(count)
            elif cell.startswith("fakeram"):
                macros += int(count)
        usage[name] = {"cells": int(cells), "area": float(area), "flops": flops, "macros": macros}
    if "design hierarchy" not in usage:
        raise ReportError("cell usage: no design hierarchy section")
    return usage


# -----------------------------------------------------------------------------
# Paths
# -----------------------------------------------------------------------------
def paths(text, where):
    found = []
    for block in re.split(r"^(?=Endpoint )", text, flags=re.MULTILINE)[1:]:
        end = re.match(r"Endpoint (\S+), slack (-?[\d.]+)", block)
        start = re.search(r"^Startpoint (\S+),", block, re.MULTILINE)
        if not end or not start:
            raise ReportError(f"{where}: unparsed path block")
        levels = len(re.findall(r" -> \S+ \(", block))
        found.append({"start": start.group(1), "end": end.group(1),
                      "slack": float(end.group(2)), "levels": levels})
    if not found:
        raise ReportError(f"{where}: no path")
    return found


# Path ends are ports or cells of kept units; the top holds no register.
def owner(point, instances):
    if "/" not in point:
        return "port"
    return unit_name(instances.get(point.split("/", 1)[0], "top level"))


def point_name(point):
    return re.sub(r"\$_[A-Z0-9_]+_", "", point)


# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
def main():
    report_dir, top, seconds = sys.argv[1], sys.argv[2], sys.argv[3]
    lines = []
    try:
        results = read(report_dir, "results.rpt")
        total_cells = int(figure(r"^cells (\d+)$", results, "results"))
        total_flops = int(figure(r"^registers (\d+)$", results, "results"))
        total_area = float(figure(r"^area ([\d.]+)$", results, "results"))
        worst = float(figure(r"^worst slack (-?[\d.]+)$", results, "results"))
        tns = float(figure(r"^total negative slack (-?[\d.]+)$", results, "results"))
        estimate = read(report_dir, "estimate.rpt")
        estimate_slacks = [float(s) for s in re.findall(r"^Path from .*, slack (-?[\d.]+)$",
                                                          estimate, re.MULTILINE)]
        if not estimate_slacks:
            raise ReportError("estimate: no path with a slack")
        period = float(figure(r"^Module \S+: period ([\d.]+),", estimate, "estimate"))

        netlist = os.path.join(report_dir, f"{top}.v")
        if not os.path.isfile(netlist):
            raise ReportError("netlist: missing")
        instances = top_instances(netlist, top)
        usage = module_usage(read(report_dir, "cell_usage.rpt"))

        # per unit
        units = {}
        for instance, module in sorted(instances.items()):
            if module not in usage:
                raise ReportError(f"cell usage: no section for module {module}")
            unit = units.setdefault(unit_name(module), {"instances": [], "cells": 0, "area": 0.0,
                                                         "flops": 0, "macros": 0})
            unit["instances"].append(instance)
            for key in ("cells", "area", "flops", "macros"):
                unit[key] += usage[module][key]
        units["top level"] = dict(usage[top], instances=["-"])
        unit_cells = sum(u["cells"] for u in units.values())
        unit_flops = sum(u["flops"] for u in units.values())
        if unit_cells != total_cells:
            raise ReportError(f"cell usage: units hold {unit_cells} cells, the design {total_cells}")
        if unit_flops != total_flops:
            raise ReportError(f"cell usage: units hold {unit_flops} flops, the design {total_flops}")

        worst_paths = paths(read(report_dir, "worst_paths.rpt"), "worst paths")
        if len(worst_paths) != 10:
            raise ReportError(f"worst paths: {len(worst_paths)} paths, not 10")
        endpoints = []
        for line in read(report_dir, "endpoints.rpt").splitlines():
            match = re.match(r"Endpoint (\S+), slack (-?[\d.]+), from (\S+)$", line)
            if not match:
                raise ReportError(f"endpoints: unparsed line {line!r}")
            endpoints.append((match.group(1), float(match.group(2))))
        if abs(min(slack for _, slack in endpoints) - worst) > 0.1:
            raise ReportError("endpoints: the worst endpoint differs from the worst slack")
        named = []
        for name in read(report_dir, "named_paths.txt").split():
            named.append((name, paths(read(report_dir, f"path_{name}.rpt"), f"path {name}")[0]))
    except (ReportError, OSError, ValueError) as error:
        print(f"synth_summary: {error}", file=sys.stderr)
        return 1

    failing = [p for p in worst_paths if p["slack"] < 0] + \
              [p for _, p in named if p["slack"] < 0]

    lines.append(f"Synthesis of {top}, ASAP7 RVT slow corner, clock period {period:.0f} ps")
    lines.append(f"Run time: {seconds} s")
    lines.append("")
    lines.append("Setup slack (ps)")
    lines.append(f"  worst, static timing of the netlist     {worst:10.1f}")
    lines.append(f"  total negative, same timing             {tns:10.1f}")
    lines.append(f"  worst, estimate of the layout           {min(estimate_slacks):10.1f}")
    lines.append(f"  verdict                                 "
                 f"{'met' if worst >= 0 else 'VIOLATED'}")
    lines.append("")
    lines.append("Setup slack by the unit that captures (ps)")
    lines.append(f"  {'unit':<12} {'endpoints':>9} {'worst':>9} {'failing':>8}")
    by_unit = {}
    for point, slack in endpoints:
        by_unit.setdefault(owner(point, instances), []).append(slack)
    for name in sorted(by_unit, key=lambda n: (n == "port", n)):
        slacks = by_unit[name]
        failing_ends = sum(1 for slack in slacks if slack < 0)
        lines.append(f"  {name:<12} {len(slacks):>9} {min(slacks):>9.1f} {failing_ends:>8}")
    lines.append("")
    lines.append("Cells, area and flops by unit")
    lines.append(f"  {'unit':<12} {'instances':<42} {'cells':>8} {'area um2':>10} "
                 f"{'flops':>7} {'macros':>6}")
    for name in sorted(units, key=lambda n: (n == "top level", n)):
        unit = units[name]
        lines.append(f"  {name:<12} {' '.join(unit['instances']):<42} {unit['cells']:>8} "
                     f"{unit['area']:>10.1f} {unit['flops']:>7} {unit['macros']:>6}")
    lines.append(f"  {'total':<12} {'':<42} {total_cells:>8} {total_area:>10.1f} "
                 f"{total_flops:>7}")
    lines.append("")

    def path_line(label, path):
        return (f"  {label:<14} {path['slack']:>8.1f} {path['levels']:>6}  "
                f"{owner(path['start'], instances):<11} {owner(path['end'], instances):<11} "
                f"{point_name(path['start'])} -> {point_name(path['end'])}")

    header = f"  {'':<14} {'slack':>8} {'levels':>6}  {'starts in':<11} {'ends in':<11} path"
    lines.append("Named paths (ps)")
    lines.append(header)
    for name, path in named:
        lines.append(path_line(name, path))
    lines.append("")
    lines.append("Ten worst paths (ps)")
    lines.append(header)
    for rank, path in enumerate(worst_paths, 1):
        lines.append(path_line(str(rank), path))
    lines.append("")
    lines.append(f"Failing paths listed above: {len(failing)}")
    lines.append("Hold is not timed in synthesis.")
    print("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())

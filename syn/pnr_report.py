#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : figures and verdict of a finished layout run
# =============================================================================

import argparse
import pathlib
import re
import sys

CORNERS = ("WC", "BC")

# Stage logs of the flow, in order; each must end with its run time
STAGES = (
    "1_synth",
    "2_1_floorplan",
    "2_2_floorplan_macro",
    "2_3_floorplan_tapcell",
    "2_4_floorplan_pdn",
    "3_1_place_gp_skip_io",
    "3_2_place_iop",
    "3_3_place_gp",
    "3_4_place_resized",
    "3_5_place_dp",
    "4_1_cts",
    "5_1_grt",
    "5_2_route",
    "5_3_fillcell",
    "6_1_fill",
    "6_1_merge",
    "6_report",
)

# Figures of signoff_report.tcl: name, then one value or a corner and values
SIGNOFF_CORNER_KEYS = {
    "setup_slack": 1,
    "hold_slack": 1,
    "recovery_slack": 1,
    "removal_slack": 1,
    "setup_failing_ends": 1,
    "hold_failing_ends": 1,
    "power": 4,
}
SIGNOFF_KEYS = (
    "time_unit",
    "power_unit",
    "async_pins",
    "cells",
    "macros",
    "physical_cells",
    "signal_nets",
    "routed_nets",
    "reset_tree_cells",
    "reset_tree_levels",
    "reset_tree_async_pins",
    "reset_tree_other_loads",
)

ELAPSED_RE = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\.")
AREA_RE = re.compile(r"^Design area (\d+(?:\.\d+)?) um\^2 (\d+(?:\.\d+)?)% utilization\.$")
DRC_COUNT_RE = re.compile(r"Number of violations = (\d+)\.?$")


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"{path}: report is missing")
    return path.read_text(errors="replace").splitlines()


# -----------------------------------------------------------------------------
# Readers
# -----------------------------------------------------------------------------
def stage_seconds(log_dir):
    seconds = {}
    for stage in STAGES:
        lines = read_lines(log_dir / f"{stage}.log")
        times = [ELAPSED_RE.match(line) for line in lines]
        times = [match for match in times if match]
        if not times:
            raise ReportError(f"{log_dir / stage}.log: no run time line")
        hours, minutes, secs = times[-1].groups()
        seconds[stage] = int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
    return seconds


def signoff_figures(report_dir):
    path = report_dir / "nas_signoff.rpt"
    figures = {}
    corner_figures = {corner: {} for corner in CORNERS}
    for number, line in enumerate(read_lines(path), 1):
        words = line.split()
        if not words:
            continue
        name = words[0]
        if name in SIGNOFF_CORNER_KEYS and len(words) == 2 + SIGNOFF_CORNER_KEYS[name] \
                and words[1] in CORNERS:
            corner_figures[words[1]][name] = words[2:]
        elif name in SIGNOFF_KEYS and len(words) == 2:
            figures[name] = words[1]
        else:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
    for name in SIGNOFF_KEYS:
        if name not in figures:
            raise ReportError(f"{path}: figure {name} is missing")
    for corner in CORNERS:
        for name in SIGNOFF_CORNER_KEYS:
            if name not in corner_figures[corner]:
                raise ReportError(f"{path}: figure {name} of corner {corner} is missing")
    return figures, corner_figures


def drc_count(report_dir, log_dir):
    # Each violation of the router's report starts with its type line,
    # followed by its sources and its box.
    path = report_dir / "5_route_drc.rpt"
    count = 0
    for number, line in enumerate(read_lines(path), 1):
        stripped = line.strip()
        if stripped.startswith("violation type:"):
            count += 1
        elif stripped == "" or stripped.startswith(("srcs:", "bbox =", "bbox=")):
            continue
        else:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
    logged = None
    for line in read_lines(log_dir / "5_2_route.log"):
        match = DRC_COUNT_RE.search(line)
        if match:
            logged = int(match.group(1))
    if logged is None:
        raise ReportError(f"{log_dir}/5_2_route.log: no violation count line")
    if logged != count:
        raise ReportError(f"{path}: {count} violations, the router's log says {logged}")
    return count


def design_area(log_dir):
    found = None
    for line in read_lines(log_dir / "6_report.log"):
        match = AREA_RE.match(line.strip())
        if match:
            found = (float(match.group(1)), float(match.group(2)))
    if found is None:
        raise ReportError(f"{log_dir}/6_report.log: no design area line")
    return found


def number(text, what):
    try:
        return float(text)
    except ValueError:
        raise ReportError(f"{what} is '{text}', not a number") from None


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--logs", required=True, type=pathlib.Path)
    parser.add_argument("--reports", required=True, type=pathlib.Path)
    parser.add_argument("--synth-seconds", type=float)
    args = parser.parse_args()

    try:
        seconds = stage_seconds(args.logs)
        figures, corner_figures = signoff_figures(args.reports)
        drc = drc_count(args.reports, args.logs)
        area, utilization = design_area(args.logs)
        unit = figures["time_unit"]
        nets = int(number(figures["signal_nets"], "signal_nets"))
        routed = int(number(figures["routed_nets"], "routed_nets"))
        slacks = {}
        for corner in CORNERS:
            for name in ("setup_slack", "hold_slack", "recovery_slack", "removal_slack"):
                slacks[corner, name] = number(corner_figures[corner][name][0], f"{name} {corner}")
            for value in corner_figures[corner]["power"]:
                number(value, f"power {corner}")
    except ReportError as error:
        print(f"pnr_report: {error}")
        return 1

    print("Layout figures")
    print(f"  {'Signal nets routed':<28}{routed} of {nets}")
    print(f"  {'Router DRC violations':<28}{drc}")
    print(f"  {'Cells':<28}{figures['cells']} (and {figures['physical_cells']} fill, decap and tap cells)")
    print(f"  {'Macros':<28}{figures['macros']}")
    print(f"  {'Design area':<28}{area:.0f} um2")
    print(f"  {'Utilization':<28}{utilization:.0f} %")
    print(f"  {'Set and reset pins':<28}{figures['async_pins']}")
    print(f"  {'Reset tree':<28}{figures['reset_tree_cells']} buffers and inverters in "
          f"{figures['reset_tree_levels']} levels to {figures['reset_tree_async_pins']} reset pins, "
          f"{figures['reset_tree_other_loads']} other loads")
    print()
    print(f"  {'Corner':<8}{'Setup':>10}{'Hold':>10}{'Recovery':>10}{'Removal':>10}"
          f"{'Ends < 0':>12}{'Power':>12}")
    for corner in CORNERS:
        row = corner_figures[corner]
        failing = f"{row['setup_failing_ends'][0]}/{row['hold_failing_ends'][0]}"
        power = number(row["power"][3], f"power {corner}") * 1e3
        print(f"  {corner:<8}"
              + "".join(f"{slacks[corner, name]:>10.1f}"
                        for name in ("setup_slack", "hold_slack", "recovery_slack", "removal_slack"))
              + f"{failing:>12}{power:>9.1f} mW")
    print(f"  (slack in {unit}, worst of each check; ends < 0 counts setup and hold ends;")
    print("  power by the timer's default switching activity, with no simulation)")
    print()
    print("Run time by stage")
    if args.synth_seconds is not None:
        print(f"  {'synthesis':<28}{args.synth_seconds:>8.0f} s")
    for stage, value in seconds.items():
        print(f"  {stage:<28}{value:>8.0f} s")
    print(f"  {'layout in all':<28}{sum(seconds.values()):>8.0f} s")
    print()

    failures = []
    if routed != nets:
        failures.append(f"{nets - routed} signal nets without wire")
    if drc:
        failures.append(f"{drc} router DRC violations")
    for (corner, name), value in slacks.items():
        if value < 0:
            failures.append(f"{name.replace('_', ' ')} {value:.1f} {unit} at {corner}")
    for failure in failures:
        print(f"FAIL  {failure}")
    if not failures:
        print("PASS  every net routed, no router DRC violation, no negative slack at WC and BC")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

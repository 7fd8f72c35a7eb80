#!/usr/bin/env python3
"""Checks the layout's sign-off figures against the requirements.

Usage: check_layout.py REPORTS_DIR LOGS_DIR SYNTH_CELLS_REPORT
"""
import json
import pathlib
import re
import sys

CORNERS = ("WC", "BC")


def read_figures(path):
    figures = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) != 2:
            raise ValueError(f"{path}: unparsed line: {line}")
        figures[words[0]] = float(words[1])
    return figures


def count_drc(path):
    # The router's report has one block for each violation, opened by its type.
    text = path.read_text()
    return len(re.findall(r"^\s*violation type:", text, re.MULTILINE))


def route_metric(path):
    # The router's own count of violations left after its last pass
    metrics = json.loads(path.read_text())
    keys = [key for key in metrics if key.endswith("route__drc_errors")]
    if len(keys) != 1:
        raise ValueError(f"{path}: no single count of router violations")
    return int(metrics[keys[0]])


def synth_cells(path):
    # With kept modules the report lists each module, and the whole design
    # comes last, under its own heading.
    text = path.read_text().split("=== design hierarchy ===")[-1]
    match = re.search(r"^\s*(\d+)\s+[\d.]+\s+cells$", text, re.MULTILINE)
    if not match:
        raise ValueError(f"{path}: no cell count")
    return int(match.group(1))


def main():
    reports, logs, cells_report = (pathlib.Path(argument) for argument in sys.argv[1:4])
    rows = []
    problems = []

    def check(name, value, met, required):
        rows.append((name, value, required, "yes" if met else "NO"))
        if not met:
            problems.append(name)

    try:
        figures = read_figures(reports / "signoff.txt")
        drc = route_metric(logs / "5_2_route.json")
        if count_drc(reports / "5_route_drc.rpt") != drc:
            raise ValueError("the router's report and its count of violations disagree")
        cells = synth_cells(cells_report)
        for corner in CORNERS:
            setup = figures[f"setup_slack_ps_{corner}"]
            hold = figures[f"hold_slack_ps_{corner}"]
            check(f"setup slack {corner} (ps)", f"{setup:.1f}", setup >= 0, ">= 0")
            check(f"hold slack {corner} (ps)", f"{hold:.1f}", hold >= 0, ">= 0")
        unrouted = int(figures["nets_unrouted"])
        check("nets routed", f"{int(figures['nets_routed'])} of {int(figures['nets_routed']) + unrouted}",
              unrouted == 0, "all")
        check("router DRC violations", str(drc), drc == 0, "0")
        warnings = int(figures["port_delay_warnings"])
        check("ports without a min or max delay", str(warnings), warnings == 0, "0")
        rows.append(("cells after synthesis", str(cells), "", ""))
        rows.append(("cells placed, without fillers and taps", str(int(figures["cells_placed"])), "", ""))
        rows.append(("SRAM macros", str(int(figures["macros_placed"])), "", ""))
        rows.append(("die area (um2)", str(int(figures["die_area_um2"])), "", ""))
    except (OSError, KeyError, ValueError) as error:
        print(f"pnr: a figure is missing or unparsed: {error}")
        return 1

    for name, value, required, met in rows:
        print(f"  {name:40} {value:>16} {required:>6} {met:>4}")
    if problems:
        print("pnr: missed: " + ", ".join(problems))
        return 1
    print("pnr: every layout figure meets its requirement")
    return 0


if __name__ == "__main__":
    sys.exit(main())

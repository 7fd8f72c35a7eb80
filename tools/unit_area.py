#!/usr/bin/env python3
import argparse
import re
import sys

HEADING_RE = re.compile(r"^=== (.+) ===$")
TOTAL_RE = re.compile(r"^\s*(\d+)\s+([\d.]+)\s+cells$")
CELL_RE = re.compile(r"^\s*(\d+)\s+([\d.]+)\s+(\S+)$")
# Ports and kept modules below a module are listed without an area
LISTING_RE = re.compile(r"^\s*\d+\s+-\s+\S+( bits)?$")
AREA_RE = re.compile(r"^\s*(Chip area for|of which used for)")

# Flip-flops and latches of the ASAP7 cell library. Any cell outside that
# library is an SRAM macro.
FLOP_RE = re.compile(r"^(DFF|SDF|DHL|DLL|ASYNC_DFF)")
LIBRARY_CELL_RE = re.compile(r"_ASAP7_75t_[A-Z]+$")

HIERARCHY = "design hierarchy"


def read_report(path):
    blocks = {}
    order = []
    current = None
    with open(path) as report:
        for number, line in enumerate(report, 1):
            text = line.rstrip("\n")
            heading = HEADING_RE.match(text)
            if heading:
                current = {"cells": None, "area": None, "flops": 0, "macros": 0, "listed": 0}
                blocks[heading.group(1)] = current
                order.append(heading.group(1))
                continue
            if not text.strip() or LISTING_RE.match(text) or AREA_RE.match(text):
                continue
            if current is None:
                raise ValueError(f"{path}:{number}: line outside a module block: {text}")
            total = TOTAL_RE.match(text)
            if total:
                current["cells"] = int(total.group(1))
                current["area"] = float(total.group(2))
                continue
            cell = CELL_RE.match(text)
            if not cell:
                raise ValueError(f"{path}:{number}: unparsed line: {text}")
            count, name = int(cell.group(1)), cell.group(3)
            current["listed"] += count
            if not LIBRARY_CELL_RE.search(name):
                current["macros"] += count
            elif FLOP_RE.match(name):
                current["flops"] += count
    return order, blocks


def main():
    parser = argparse.ArgumentParser(description="Cells, flops and area of each kept unit")
    parser.add_argument("report", help="cell report of a synthesis with the units kept")
    parser.add_argument("--rst", action="store_true", help="print a reStructuredText list table")
    args = parser.parse_args()

    order, blocks = read_report(args.report)
    if HIERARCHY not in blocks:
        raise ValueError(f"{args.report}: no block for the whole design")
    units = [name for name in order if name != HIERARCHY]
    if not units:
        raise ValueError(f"{args.report}: no module blocks")
    for name in order:
        block = blocks[name]
        if block["cells"] is None:
            raise ValueError(f"{args.report}: no cell count for {name}")
        if block["listed"] != block["cells"]:
            raise ValueError(f"{args.report}: the cells listed for {name} do not add up to its count")

    # Each block counts only the cells of its own module, so the units must
    # add up to the whole design.
    whole = blocks[HIERARCHY]
    for key in ("cells", "flops", "macros"):
        if sum(blocks[name][key] for name in units) != whole[key]:
            raise ValueError(f"{args.report}: the units' {key} do not add up to the design's")
    if abs(sum(blocks[name]["area"] for name in units) - whole["area"]) > 0.01 * len(units):
        raise ValueError(f"{args.report}: the units' area does not add up to the design's")

    rows = [(name, blocks[name]) for name in sorted(units, key=lambda name: -blocks[name]["area"])]
    rows.append(("whole block", whole))
    if args.rst:
        print(".. list-table::\n   :header-rows: 1\n")
        for cells in [("unit", "cells", "flops", "SRAM macros", "area (um2)")] + [
                (name if name == "whole block" else f"``{name}``", f"{b['cells']:,}", f"{b['flops']:,}",
                 f"{b['macros']}", f"{b['area']:,.0f}")
                for name, b in rows]:
            print("   * - " + "\n     - ".join(cells))
        return
    print(f"{'unit':<22} {'cells':>8} {'flops':>7} {'macros':>6} {'area um2':>10} {'area %':>6}")
    for name, block in rows:
        share = 100.0 * block["area"] / whole["area"]
        print(f"{name:<22} {block['cells']:>8} {block['flops']:>7} {block['macros']:>6} "
              f"{block['area']:>10.1f} {share:>6.1f}")


if __name__ == "__main__":
    try:
        main()
    except (OSError, ValueError) as error:
        print(f"unit_area: {error}", file=sys.stderr)
        sys.exit(1)

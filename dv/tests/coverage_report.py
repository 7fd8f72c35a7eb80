#!/usr/bin/env python3
"""Report line, branch and cover-point coverage of the RTL from merged Verilator data.

Reads one coverage data file written by verilator_coverage --write, keeps
the points in rtl/, drops the lines listed in the waiver file, and prints
each file's figures and the totals against the required percentage. Exits
non-zero when a total is below it, when a waiver has no reason, or when no
point was found.
"""
import collections
import re
import sys


def read_points(path):
    points = collections.defaultdict(int)
    with open(path, encoding="latin-1") as data:
        for line in data:
            match = re.match(r"^C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:] if "\x02" in item)
            source = fields.get("f", "")
            if not source.startswith("rtl/"):
                continue
            page = fields.get("page", "")
            kind = page.split("/")[0].replace("v_", "") if page else fields.get("t", "")
            key = (source, int(fields.get("l", "0")), fields.get("n", ""), kind, fields.get("o", ""))
            points[key] += int(match.group(2))
    return points


def read_waivers(path):
    waivers = []
    with open(path) as table:
        for number, line in enumerate(table, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            match = re.match(r"^(\S+):(\d+)(?:-(\d+))?\s+(.*)$", line)
            if not match or not match.group(4).strip():
                sys.exit(f"coverage: waiver line {number} has no file, line range and reason: {line}")
            first = int(match.group(2))
            waivers.append((match.group(1), first, int(match.group(3) or first), match.group(4).strip()))
    return waivers


def main():
    data, waiver_path, required = sys.argv[1], sys.argv[2], float(sys.argv[3])
    points = read_points(data)
    waivers = read_waivers(waiver_path)
    if not points:
        sys.exit("coverage: no RTL coverage point in " + data)

    totals = collections.defaultdict(lambda: [0, 0])
    files = collections.defaultdict(lambda: collections.defaultdict(lambda: [0, 0]))
    misses = []
    waived = 0
    for (source, line, _, kind, comment), count in sorted(points.items()):
        if any(source == w[0] and w[1] <= line <= w[2] for w in waivers):
            waived += 1
            continue
        group = "cover" if kind == "user" else ("branch" if kind in ("branch", "if", "case", "else") else "line")
        files[source][group][0] += count > 0
        files[source][group][1] += 1
        totals[group][0] += count > 0
        totals[group][1] += 1
        if group == "cover" and count == 0:
            misses.append(f"{source}:{line} {comment}")

    def share(pair):
        return 100.0 * pair[0] / pair[1] if pair[1] else 100.0

    print(f"{'file':40} {'lines':>16} {'branches':>16}")
    for source in sorted(files):
        line, branch = files[source]["line"], files[source]["branch"]
        mark = "" if share(line) >= required and share(branch) >= required else "  below"
        print(f"{source:40} {line[0]:5}/{line[1]:<5} {share(line):5.1f}% {branch[0]:5}/{branch[1]:<5} {share(branch):5.1f}%{mark}")
    print(f"{'total':40} {totals['line'][0]:5}/{totals['line'][1]:<5} {share(totals['line']):5.1f}% "
          f"{totals['branch'][0]:5}/{totals['branch'][1]:<5} {share(totals['branch']):5.1f}%")
    print(f"cover points: {totals['cover'][0]} of {totals['cover'][1]} hit")
    for miss in misses:
        print(f"  never hit: {miss}")
    print(f"waived points: {waived}, in {len(waivers)} waivers of {waiver_path}")

    failed = [f"{group}s below the required {required:.0f}%" for group in ("line", "branch")
              if share(totals[group]) < required]
    if totals["cover"][0] < totals["cover"][1]:
        failed.append(f"{totals['cover'][1] - totals['cover'][0]} cover points never hit")
    if failed:
        print("coverage: " + ", ".join(failed))
        sys.exit(1)
    print(f"coverage: lines and branches at or above the required {required:.0f}%, every cover point hit")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the RTL, for each shipped build.

Usage: coverage_report.py MERGED WAIVERS KNOWN_MISSES REQUIRED BUILD=DATA...

MERGED holds the hits of every run. Each BUILD=DATA names a build and the
merged data of its own top-level runs, which lists every point that the build
contains, hit or not. A build's figure counts the points of its own data that
any run hit, so a unit test counts towards every build that holds its lines.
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


def read_ranges(path, what):
    ranges = []
    with open(path) as table:
        for number, line in enumerate(table, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            match = re.match(r"^(\S+):(\d+)(?:-(\d+))?\s+(.*)$", line)
            if not match or not match.group(4).strip():
                sys.exit(f"coverage: {what} line {number} of {path} has no file, line range and reason: {line}")
            first = int(match.group(2))
            ranges.append((match.group(1), first, int(match.group(3) or first), match.group(4).strip()))
    return ranges


def read_known_misses(path):
    misses = {}
    with open(path) as table:
        for number, line in enumerate(table, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            match = re.match(r"^(\S+):(\w+)\s+(\S.*)$", line)
            if not match:
                sys.exit(f"coverage: known miss line {number} of {path} has no file, cover name and reason: {line}")
            misses[(match.group(1), match.group(2))] = match.group(3)
    return misses


def listed(ranges, source, line):
    for entry in ranges:
        if entry[0] == source and entry[1] <= line <= entry[2]:
            return entry
    return None


def group_of(kind):
    if kind == "user":
        return "cover"
    return "branch" if kind in ("branch", "if", "case", "else") else "line"


def share(pair):
    return 100.0 * pair[0] / pair[1] if pair[1] else 100.0


def main():
    merged_path, waiver_path, known_path, required = sys.argv[1:5]
    required = float(required)
    builds = [argument.split("=", 1) for argument in sys.argv[5:]]
    hits = read_points(merged_path)
    waivers = read_ranges(waiver_path, "waiver")
    known_misses = read_known_misses(known_path)
    if not hits or not builds:
        sys.exit("coverage: no RTL coverage point in " + merged_path)

    passed = failed = 0
    problems = []
    covers = {}
    waived_points = 0
    for build, data_path in builds:
        universe = read_points(data_path)
        if not universe:
            print(f"coverage: the {build} build has no RTL coverage point in {data_path}")
            failed += 1
            problems.append(f"{build} build has no data")
            continue
        totals = collections.defaultdict(lambda: [0, 0])
        files = collections.defaultdict(lambda: collections.defaultdict(lambda: [0, 0]))
        for key in sorted(universe):
            source, line, _, kind, comment = key
            if listed(waivers, source, line):
                waived_points += 1
                continue
            group = group_of(kind)
            hit = hits.get(key, 0) > 0
            if group == "cover":
                covers[(source, line, comment)] = covers.get((source, line, comment), False) or hit
                continue
            files[source][group][0] += hit
            files[source][group][1] += 1
            totals[group][0] += hit
            totals[group][1] += 1

        print(f"{build} build")
        print(f"  {'file':40} {'lines':>18} {'branches':>18}")
        for source in sorted(files):
            line, branch = files[source]["line"], files[source]["branch"]
            mark = "" if share(line) >= required and share(branch) >= required else "  below"
            print(f"  {source:40} {line[0]:5}/{line[1]:<5} {share(line):5.1f}% "
                  f"{branch[0]:5}/{branch[1]:<5} {share(branch):5.1f}%{mark}")
        print(f"  {'total':40} {totals['line'][0]:5}/{totals['line'][1]:<5} {share(totals['line']):5.1f}% "
              f"{totals['branch'][0]:5}/{totals['branch'][1]:<5} {share(totals['branch']):5.1f}%")
        for group, plural in (("line", "lines"), ("branch", "branches")):
            figure = share(totals[group])
            if figure >= required:
                passed += 1
            else:
                failed += 1
                problems.append(f"{plural} of the {build} build at {figure:.1f}%, below {required:.0f}%")

    # COVER POINTS
    known_failed = []
    print(f"cover points: {sum(covers.values())} of {len(covers)} hit")
    for (source, line, comment), hit in sorted(covers.items()):
        known = known_misses.get((source, comment))
        if hit:
            passed += 1
            if known:
                print(f"  hit, though listed as a known miss: {source}:{line} {comment}")
            continue
        failed += 1
        if known:
            known_failed.append(f"{source}:{line}")
            print(f"  never hit, a known miss: {source}:{line} {comment} ({known})")
        else:
            problems.append(f"cover point {source}:{line} {comment} never hit")
            print(f"  never hit: {source}:{line} {comment}")
    print(f"waived points: {waived_points}, in {len(waivers)} waivers of {waiver_path}")

    if problems:
        print("coverage: " + "; ".join(problems))
    else:
        print(f"coverage: lines and branches of every build at or above {required:.0f}%, "
              f"every cover point hit{' but the known misses' if known_failed else ''}")
    print(f"{passed} passed, {failed} failed")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the RTL, for each shipped build.

Usage: coverage_report.py [--runs DIR] [--table FILE] [--run-log FILE --run-status N]
                          MERGED WAIVERS KNOWN_MISSES REQUIRED BUILD=DATA...

MERGED holds the hits of every run. Each BUILD=DATA names a build and the
merged data of its own top-level runs, which lists every point that the build
contains, hit or not. A build's figure counts the points of its own data that
any run hit, so a unit test counts towards every build that holds its lines.

Cover points are those of rtl/ and of the bind files in dv/cover/, named by
file and label. With --runs, every folder under DIR that holds a
coverage.dat is one test run, and --table lists each cover point with its
hits and the runs that reached it. With --run-log, the test runner's log of
these runs and its exit status, the runs count in the closing line, and a run
that failed without a known-issue mark fails the report.
"""
import argparse
import collections
import os
import re
import sys

COVERED_SOURCES = ("rtl/", "dv/cover/")


def parse_line(line):
    match = re.match(r"^C '(.*)' (\d+)$", line.rstrip("\n"))
    if not match:
        return None
    fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:] if "\x02" in item)
    source = fields.get("f", "")
    if not source.startswith(COVERED_SOURCES):
        return None
    page = fields.get("page", "")
    kind = page.split("/")[0].replace("v_", "") if page else fields.get("t", "")
    key = (source, int(fields.get("l", "0")), fields.get("n", ""), kind, fields.get("o", ""))
    return key, int(match.group(2))


def read_points(path):
    points = collections.defaultdict(int)
    with open(path, encoding="latin-1") as data:
        for line in data:
            parsed = parse_line(line)
            if parsed:
                points[parsed[0]] += parsed[1]
    return points


def read_cover_hits(path):
    hits = collections.defaultdict(int)
    with open(path, encoding="latin-1") as data:
        for line in data:
            if "v_user" not in line:
                continue
            parsed = parse_line(line)
            if parsed:
                source, _, _, _, name = parsed[0]
                hits[(source, name)] += parsed[1]
    return hits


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


def run_hits(folder):
    runs = {}
    for name in sorted(os.listdir(folder)):
        path = os.path.join(folder, name, "coverage.dat")
        if os.path.isfile(path):
            runs[name] = read_cover_hits(path)
    return runs


def read_run_log(path):
    summary = None
    failures = []
    known = []
    with open(path) as log:
        for line in log:
            match = re.match(r"^(\d+) passed, (\d+) failed$", line.rstrip("\n"))
            if match:
                summary = (int(match.group(1)), int(match.group(2)))
            elif line.startswith("FAIL "):
                failures.append(line.split()[1].rstrip(":"))
            elif line.startswith("KNOWN "):
                known.append(line.split()[1])
    return summary, failures, known


def write_table(path, covers, totals, runs, known_misses):
    with open(path, "w") as table:
        table.write("# cover point, hits over every run, top-level runs that reached it\n")
        for (source, name), (line, hit) in sorted(covers.items()):
            reached = [run for run, hits in runs.items() if hits.get((source, name), 0) > 0]
            if hit:
                where = " ".join(reached) if reached else "unit tests only"
            else:
                where = "never" + (" (known miss)" if (source, name) in known_misses else "")
            table.write(f"{source}:{line} {name} {totals.get((source, name), 0)} {where}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--runs", help="folder of per-test coverage runs")
    parser.add_argument("--table", help="file for the list of cover points and the runs that reach them")
    parser.add_argument("--run-log", help="the test runner's log of the coverage runs")
    parser.add_argument("--run-status", type=int, help="the test runner's exit status")
    parser.add_argument("merged")
    parser.add_argument("waivers")
    parser.add_argument("known")
    parser.add_argument("required", type=float)
    parser.add_argument("builds", nargs="+")
    options = parser.parse_args()
    if options.run_log and options.run_status is None:
        parser.error("--run-log needs --run-status")

    required = options.required
    builds = [argument.split("=", 1) for argument in options.builds]
    hits = read_points(options.merged)
    waivers = read_ranges(options.waivers, "waiver")
    known_misses = read_known_misses(options.known)
    if not hits or not builds:
        sys.exit("coverage: no RTL coverage point in " + options.merged)

    passed = failed = 0
    problems = []
    covers = {}
    cover_totals = collections.defaultdict(int)
    waived_points = 0

    # TEST RUNS
    # The runner counts a known issue that fails as failed, and fails only
    # on the others.
    if options.run_log:
        summary, failures, known = read_run_log(options.run_log)
        if summary is None:
            failed += 1
            problems.append(f"no summary line in {options.run_log}")
        else:
            passed += summary[0]
            failed += summary[1]
            print(f"test runs: {summary[0]} passed, {summary[1]} failed, of which {len(known)} known issues")
            if summary[0] + summary[1] == 0:
                problems.append("no test run")
        if failures:
            problems.append(f"runs failed without a known-issue mark: {' '.join(failures)}")
        elif options.run_status != 0:
            problems.append(f"the test runner ended with status {options.run_status}")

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
                # A label is unique in its file, and the same point of both
                # builds is one point
                name = (source, comment)
                covers[name] = (line, covers.get(name, (line, False))[1] or hit)
                cover_totals[name] = max(cover_totals[name], hits.get(key, 0))
                continue
            if not source.startswith("rtl/"):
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
    # An unreached point fails unless it is a known miss, and a known miss
    # that is reached, or that names no point, fails too, so the list of
    # misses cannot go stale.
    reached = sum(1 for _, hit in covers.values() if hit)
    print(f"cover points: {reached} of {len(covers)} hit")
    known_failed = []
    for (source, name), (line, hit) in sorted(covers.items()):
        known = known_misses.get((source, name))
        if hit and not known:
            passed += 1
        elif hit:
            failed += 1
            problems.append(f"cover point {source}:{line} {name} is hit but listed as a known miss")
            print(f"  hit, though listed as a known miss: {source}:{line} {name}")
        elif known:
            failed += 1
            known_failed.append(f"{source}:{line}")
            print(f"  never hit, a known miss: {source}:{line} {name} ({known})")
        else:
            failed += 1
            problems.append(f"cover point {source}:{line} {name} never hit")
            print(f"  never hit: {source}:{line} {name}")
    for source, name in sorted(set(known_misses) - set(covers)):
        failed += 1
        problems.append(f"known miss {source}:{name} names no cover point")
        print(f"  listed as a known miss, but no such cover point: {source}:{name}")
    print(f"waived points: {waived_points}, in {len(waivers)} waivers of {options.waivers}")

    if options.table:
        runs = run_hits(options.runs) if options.runs else {}
        write_table(options.table, covers, cover_totals, runs, known_misses)
        print(f"cover point table: {options.table}")

    if problems:
        print("coverage: " + "; ".join(problems))
    else:
        print(f"coverage: lines and branches of every build at or above {required:.0f}%, "
              f"every cover point hit{' but the known misses' if known_failed else ''}")
    print(f"{passed} passed, {failed} failed")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())

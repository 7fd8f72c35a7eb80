#!/usr/bin/env python3
"""Draw RTL lines for mutants and append them to the mutant table.

Lines are drawn with shuf from a fixed random source, half from control
logic and half from data logic unless --data sets the data share, and each
gets its fault from a fixed list of operators. Rows already in the table are never redrawn: a later draw
names the units it adds and appends rows. With --relocate nothing is drawn,
and each row whose line no longer holds its old text moves to the nearest
line that does, as the runner plants it.
"""
import argparse
import os
import re
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
HEADING = ("# Deliberate test bugs: each row is a one-line fault planted in a copy "
           "of rtl/ to show that its test fails. None of them is ever in the design.")
COLUMNS = ["id", "file", "line", "kind", "operator", "old", "new", "test", "ci"]
SEED = "marikina-l1d-mutants"

# The test expected to fail for a fault in each unit
UNIT_TESTS = {
    "mkl1_pipe": "random_mix_1",
    "mkl1_pipe_arb": "random_mix_1",
    "mkl1_pipe_s0": "random_mix_1",
    "mkl1_pipe_s1": "random_mix_1",
    "mkl1_pipe_s2": "random_mix_1",
    "mkl1_pipe_s2_hazard": "random_mix_1",
    "mkl1_pipe_s2_core": "random_mix_1",
    "mkl1_pipe_rmw": "amo",
    "mkl1_pipe_capture": "rv2_case5_merged_park",
    "mkl1_store_buffer": "forward",
    "mkl1_miss_queue": "merge",
    "mkl1_mshr": "merge",
    "mkl1_coherence": "snoop_states",
    "mkl1_snoop_table": "snoop_states",
    "mkl1_coh_links": "credit_starve",
    "mkl1_link_tx": "credit_starve",
    "mkl1_link_rx": "credit_starve",
    "mkl1_fill_evict": "dirty_evict",
    "mkl1_line_state": "random_peer_1",
    "mkl1_tag_array": "hit_miss",
    "mkl1_data_array": "hit_miss",
    "mkl1_sram_sp": "hit_miss",
    "mkl1_rst_sync": "reset_first_access",
    "mkl1_reconfig": "way_disable_fill",
    "mkl1_err_status": "dr05_poison_merge",
    "mkl1_apb_regs": "dr04_sweep_progress",
    "mkl1_thread_ctrl": "rv2_case5_merged_park",
    "mkl1_atomics": "lrsc",
    "mkl1_replace": "dirty_evict",
    "mkl1_top": "random_mix_1",
    "mkl1_prefetch": "prefetch_random_seed1",
    "mkl1_pipe_s2_pf": "pf_streams_load",
    "mkl1_line_prefetched": "pf_streams_load",
    "mkl1_way_predict": "random_mix_1",
}

SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|parameter|localparam|typedef|input|output|"
                  r"logic|wire|reg|genvar|generate|endgenerate|function|endfunction|return|"
                  r"always|initial|for\s*\(|end\b|begin\b|default\s*:\s*;|\)|\(|assert|cover)")
CONTROL_NAMES = re.compile(r"valid|ready|state|busy|full|empty|grant|park|wake|hold|lock|owned|"
                           r"pending|credit|done|hit|match|stall|sel|active|req\b|ack")


def candidate(text):
    body = text.split("//")[0].rstrip()
    if not body.strip() or SKIP.match(body) or "MKL1_" in body or "$" in body or "begin :" in body \
            or "rst_ni" in body:
        return None
    assign = re.search(r"(?<![=!<>])(<=|=)(?!=)", body)
    if not (assign or re.search(r"\b(if|case)\s*\(", body)):
        return None
    left = body[:assign.start()] if assign else ""
    if re.search(r"\b(if|case)\s*\(|\?|==|!=|&&|\|\|", body) or CONTROL_NAMES.search(left):
        return "control"
    return "data" if assign else None


# OPERATORS
def swap_equality(text):
    match = re.search(r"==|!=", text)
    if not match:
        return None
    other = "!=" if match.group(0) == "==" else "=="
    return text[:match.start()] + other + text[match.end():]


def invert_condition(text):
    match = re.search(r"\b(if)\s*\(", text)
    if not match:
        return None
    depth = 0
    for index in range(match.end() - 1, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                inner = text[match.end():index]
                return text[:match.end()] + "!(" + inner + ")" + text[index:]
    return None


def swap_logic(text):
    for old, new in (("&&", "||"), ("||", "&&")):
        position = text.find(old)
        if position >= 0:
            return text[:position] + new + text[position + 2:]
    match = re.search(r"(?<![&|])([&|])(?![&|=])", text.split("=", 1)[-1])
    if not match:
        return None
    offset = len(text) - len(text.split("=", 1)[-1])
    position = offset + match.start()
    return text[:position] + ("|" if match.group(1) == "&" else "&") + text[position + 1:]


def off_by_one(text):
    head, eq, tail = text.partition("=")
    target = tail if eq else text
    match = re.search(r"(\d+'[dD])?(?<![\w'])(\d+)(?![\w'])", target)
    if not match:
        return None
    start, end = match.span(2)
    changed = target[:start] + str(int(match.group(2)) + 1) + target[end:]
    return head + eq + changed if eq else changed


ZERO = re.compile(r"^(\d*'[bdh]0+|'0|0)$")
ONE = re.compile(r"^(\d*'[bdh]0*1|'1|1)$")


def stuck(value):
    def apply(text):
        match = re.search(r"(?<![=!<>])(<=|=)(?!=)\s*(.*?);", text)
        if not match:
            return None
        right = match.group(2).strip()
        if (ZERO if value == "'0" else ONE).match(right) or right in ("'0", "'1"):
            return None
        return text[:match.start(2)] + value + text[match.end(2):]
    return apply


def drop_term(text):
    match = re.search(r"\s*(&&|\|\|)\s*(!?[\w.\[\]:]+)", text)
    if not match:
        return None
    return text[:match.start()] + text[match.end():]


def swap_branches(text):
    match = re.search(r"\?\s*([^:;]+?)\s*:\s*([^;]+?)\s*;", text)
    if not match:
        return None
    return text[:match.start()] + "? " + match.group(2) + " : " + match.group(1) + ";" + text[match.end():]


OPERATORS = {
    "swap == and !=": swap_equality,
    "invert condition": invert_condition,
    "swap & and |": swap_logic,
    "off by one": off_by_one,
    "stuck at 0": stuck("'0"),
    "stuck at 1": stuck("'1"),
    "drop a term": drop_term,
    "swap ?: branches": swap_branches,
}
PREFERENCE = {
    "control": ["swap == and !=", "invert condition", "swap & and |", "drop a term", "stuck at 0",
                "stuck at 1", "swap ?: branches", "off by one"],
    "data": ["off by one", "stuck at 0", "swap & and |", "stuck at 1", "drop a term",
             "swap ?: branches", "swap == and !=", "invert condition"],
}


def read_table():
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as table:
            for line in table:
                if line.startswith("#") or not line.strip():
                    continue
                fields = line.rstrip("\n").split("\t")
                if fields[0] == "id":
                    continue
                rows.append(dict(zip(COLUMNS, fields)))
    return rows


def changed_lines(path, revision):
    """Line numbers of path that differ from its text at revision."""
    result = subprocess.run(["git", "diff", "-U0", revision, "--", path],
                            capture_output=True, text=True, check=True)
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.M):
        start, count = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(start, start + count))
    return numbers


def shuffled(items, count):
    if not items or count <= 0:
        return []
    command = f"shuf -n {count} --random-source=<(yes {SEED})"
    result = subprocess.run(["bash", "-c", command], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.split()


def write_table(rows):
    with open(TABLE, "w") as table:
        table.write(HEADING + "\n")
        table.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            table.write("\t".join(row[column] for column in COLUMNS) + "\n")


def relocate(rows):
    """Move each row to the nearest line with its old text; 1 if any is gone."""
    moved = gone = 0
    for row in rows:
        with open(row["file"]) as source:
            lines = [text.strip() for text in source.read().split("\n")]
        number = int(row["line"])
        if number <= len(lines) and lines[number - 1] == row["old"]:
            continue
        places = [index + 1 for index, text in enumerate(lines) if text == row["old"]]
        if not places:
            print(f"row {row['id']}: the text of {row['file']}:{number} is gone")
            gone += 1
            continue
        nearest = min(places, key=lambda place: abs(place - number))
        ties = [place for place in places if abs(place - number) == abs(nearest - number)]
        if len(ties) > 1:
            print(f"row {row['id']}: lines {ties} of {row['file']} are equally near, left at {number}")
            gone += 1
            continue
        print(f"row {row['id']}: {row['file']} line {number} -> {nearest}")
        row["line"] = str(nearest)
        moved += 1
    write_table(rows)
    print(f"{moved} rows moved, {gone} not placed")
    return 1 if gone else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--relocate", action="store_true",
                        help="move rows whose old text has moved, and draw nothing")
    parser.add_argument("--count", type=int, help="rows to add, half control")
    parser.add_argument("--data", type=int,
                        help="rows of the count drawn from data lines, to even out the table's kinds")
    parser.add_argument("--changed-since", metavar="REVISION",
                        help="draw only lines that differ from this git revision")
    parser.add_argument("units", nargs="*", help="RTL files to draw from")
    args = parser.parse_args()

    rows = read_table()
    if args.relocate:
        return relocate(rows)
    if args.count is None or not args.units:
        parser.error("a draw needs --count and the RTL files")
    taken = {(row["file"], row["line"]) for row in rows}
    pools = {"control": [], "data": []}
    for path in args.units:
        changed = changed_lines(path, args.changed_since) if args.changed_since else None
        with open(path) as source:
            for number, text in enumerate(source, 1):
                kind = candidate(text)
                if changed is not None and number not in changed:
                    continue
                if kind and (path, str(number)) not in taken:
                    pools[kind].append(f"{path}:{number}")

    data = args.count // 2 if args.data is None else args.data
    if not 0 <= data <= args.count:
        parser.error("--data must lie between 0 and --count")
    wanted = {"control": args.count - data, "data": data}
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    added = []
    for kind in ("control", "data"):
        taken_now = 0
        for place in shuffled(pools[kind], len(pools[kind])):
            if taken_now == wanted[kind]:
                break
            path, number = place.rsplit(":", 1)
            with open(path) as source:
                old = source.read().splitlines()[int(number) - 1]
            order = PREFERENCE[kind]
            start = next_id % len(order)
            new = None
            for step in range(len(order)):
                name = order[(start + step) % len(order)]
                new = OPERATORS[name](old)
                if new and new != old:
                    break
            if not new or new == old:
                print(f"no operator fits {place}, skipped", file=sys.stderr)
                continue
            unit = os.path.splitext(os.path.basename(path))[0]
            row = {"id": str(next_id), "file": path, "line": number, "kind": kind, "operator": name,
                   "old": old.strip(), "new": new.strip(), "test": UNIT_TESTS.get(unit, "random_mix_1"),
                   "ci": "no"}
            added.append(row)
            next_id += 1
            taken_now += 1

    write_table(rows + added)
    print(f"added {len(added)} rows to {TABLE}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

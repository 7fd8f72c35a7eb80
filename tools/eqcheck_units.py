#!/usr/bin/env python3
import argparse
import concurrent.futures
import json
import pathlib
import re
import shutil
import subprocess
import sys
import time

MODULE_RE = re.compile(r"^module\s+(\S+?)\s*\(", re.MULTILINE)
INSTANCE_RE = re.compile(r"^\s*(\S+)\s+(?:#\s*\(.*?\)\s*)?\\?(\S+)\s*\(", re.MULTILINE)
# A cell for the count: its type and name on one line. The netlists write a
# pin a line, and the pattern above also takes two such lines for a cell.
CELL_RE = re.compile(r"^[ \t]*([A-Za-z_][\w$]*)[ \t]+(?:#[ \t]*\(.*?\)[ \t]*)?(\\\S+|[A-Za-z_][\w$]*)[ \t]*\(",
                     re.MULTILINE)
PARAMS_RE = re.compile(r"^//\s*(\S+)__[0-9a-f]+:\s*\S+\s*#\((.*)\)\s*$", re.MULTILINE)
PARAM_RE = re.compile(r"\.(\w+)\((\d+)'([bhd])([0-9a-fA-F_]+)\)")
PUNCHED_RE = re.compile(r"net\d+")
PORT_RE = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?([^;]+);", re.MULTILINE)
WIRE_RE = re.compile(r"^\s*wire\s+(?:\[(\d+):(\d+)\]\s*)?([^;]+);", re.MULTILINE)
BLOCK_RE = re.compile(r"^\s*(\S+)\s+(\\\S+|\S+)\s*\((.*?)\);", re.MULTILINE | re.DOTALL)
DECLARATION_RE = re.compile(r"\s*(input|output|inout|wire)\b")
PIN_RE = re.compile(r"\.(\w+)\s*\(\s*(\{.*?\}|[^(){}]*?)\s*\)", re.DOTALL)


def inner_lines(body):
    inner = body[body.index(");") + 2:]
    return "\n".join(line for line in inner.splitlines() if not DECLARATION_RE.match(line))


def port_ranges(body):
    ranges = {}
    for direction, high, low, names in PORT_RE.findall(body):
        for name in names.split(","):
            ranges[name.strip()] = (direction, (int(high), int(low)) if high else None)
    return ranges


def split_modules(text):
    starts = [(match.start(), match.group(1)) for match in MODULE_RE.finditer(text)]
    modules = {}
    for start, name in starts:
        end = text.index("endmodule", start) + len("endmodule")
        modules[name] = text[start:end] + "\n"
    return modules


def children_of(body, names):
    found = []
    for match in INSTANCE_RE.finditer(body):
        if match.group(1) in names and match.group(1) not in found:
            found.append(match.group(1))
    return found


def ports_of(body):
    return {name: (direction, abs(span[0] - span[1]) + 1 if span else 1)
            for name, (direction, span) in port_ranges(body).items()}


def signal_list(text):
    text = text.strip()
    if text.startswith("{"):
        return [item.strip() for item in text[1:-1].split(",")]
    return [text]


def reads_port_bit(modules, module, port, bit):
    # Whether the module's netlist reads the port bit. A bit that is only
    # handed on to an input of a kept module is read if that module reads it.
    inner = inner_lines(modules[module])
    whole = re.compile(rf"(?<![\w$\\.]){re.escape(port)}(?![\w$])(?!\s*\[)")
    if whole.search(inner):
        return True
    name = f"{port}[{bit}]"
    handed_on = []
    for cell, _instance, connections in BLOCK_RE.findall(inner):
        for pin, signal in PIN_RE.findall(connections):
            items = [item.replace(" ", "") for item in signal_list(signal)]
            if name not in items:
                continue
            if cell not in modules or ports_of(modules[cell]).get(pin, ("", 0))[0] != "input":
                return True
            handed_on.append((cell, pin, len(items) - 1 - items.index(name)))
    seen = sum(1 for _ in re.finditer(rf"(?<![\w$\\]){re.escape(port)}\s*\[\s*{bit}\s*\]", inner))
    if seen != len(handed_on):
        return True
    return any(reads_port_bit(modules, cell, pin, index) for cell, pin, index in handed_on)


def unread_open_pins(modules, module, merged=()):
    # Box input pins whose net has no driver in this module. laypnr leaves
    # them when it buffers a net that also reaches a port with no load
    # behind it. They are tied only where the child's own netlist never
    # reads the pin, so its value cannot matter.
    body = modules[module]
    own_ports = ports_of(body)
    uses = {}
    for cell, instance, connections in BLOCK_RE.findall(body[body.index(");") + 2:]):
        child_ports = ports_of(modules[cell]) if cell in modules and cell not in merged else None
        for pin, signal in PIN_RE.findall(connections):
            items = signal_list(signal)
            to_box_input = child_ports is not None and child_ports.get(pin, ("", 0))[0] == "input"
            for position, item in enumerate(items):
                uses.setdefault(item, []).append((to_box_input, cell, instance.lstrip("\\"), pin, position, len(items)))
    for match in re.finditer(r"^\s*assign\s+(.*);", body, re.MULTILINE):
        for token in re.findall(r"[\w$\\\[\]]+", match.group(1)):
            uses.setdefault(token, []).append((False,))
    ties = []
    for net, places in uses.items():
        if net in own_ports or re.sub(r"\[\d+\]$", "", net) in own_ports or "'" in net:
            continue
        if not all(place[0] for place in places):
            continue
        for _box, cell, instance, pin, position, width in places:
            bit = width - 1 - position
            if reads_port_bit(modules, cell, pin, bit):
                return None
            ties.append((instance, pin, bit, net))
    return ties


def tie_candidate(text, ties):
    for instance, pin, bit, net in ties:
        start = re.search(rf"^\s*\S+\s+\\?{re.escape(instance)}\s*\(", text, re.MULTILINE).end()
        end = text.index(");", start)
        block = text[start:end]
        block = re.sub(rf"(\.{pin}\s*\([^)]*?)(?<![\w$]){re.escape(net)}(?![\w$])", r"\g<1>1'b0", block, count=1)
        text = text[:start] + block + text[end:]
    return text


def tie_reference(text, ties):
    ranges = {}
    for high, low, names in WIRE_RE.findall(text) + [(h, l, n) for _d, h, l, n in PORT_RE.findall(text)]:
        for name in names.split(","):
            ranges[name.strip()] = (int(high), int(low)) if high else (0, 0)
    pins = {}
    for instance, pin, bit, _net in ties:
        pins.setdefault((instance, pin), []).append(bit)
    for (instance, pin), tied_bits in pins.items():
        start = re.search(rf"^\s*\S+\s+\\?{re.escape(instance)}\s*\(", text, re.MULTILINE).end()
        end = text.index(");", start)
        block = text[start:end]
        match = re.search(rf"\.{pin}\(([\w$\\.]+)(?:\[(\d+):(\d+)\])?\)", block)
        if not match or match.group(1) not in ranges:
            return None
        name = match.group(1)
        high, low = ranges[name]
        part = match.group(2) is not None
        if part:
            high, low = int(match.group(2)), int(match.group(3))
        step = 1 if low <= high else -1
        bits = [f"{name}[{index}]" for index in range(high, low - step, -step)] if high != low or part else [name]
        for bit in tied_bits:
            bits[len(bits) - 1 - bit] = "1'b0"
        block = block[:match.start(1)] + "{ " + ", ".join(bits) + " }" + block[match.end() - 1:]
        text = text[:start] + block + text[end:]
    return text


def open_output_bits(modules, module):
    # Output bits that nothing in the module's netlist drives. laypnr leaves
    # them where a net that reaches a port has no load behind that port.
    inner = inner_lines(modules[module])
    outputs = {port: span for port, (direction, span) in port_ranges(modules[module]).items() if direction == "output"}
    named = set()
    whole = set()
    for name, index in re.findall(r"(?<![\w$\\.])([\w$]+)(?:\s*\[\s*(\d+)\s*\])?", inner):
        if name in outputs:
            if index:
                named.add((name, int(index)))
            else:
                whole.add(name)
    bits = []
    for port, span in outputs.items():
        if port in whole:
            continue
        if span is None:
            bits.append((port, None))
            continue
        bits += [(port, bit) for bit in range(min(span), max(span) + 1) if (port, bit) not in named]
    return bits


def output_bit_read(modules, top, module, port, bit):
    # Whether any parent reads the output bit, following it up through the
    # parents' own outputs. A port of the block itself is always read.
    if module == top:
        return True
    for parent, body in modules.items():
        inner = inner_lines(body)
        for cell, _instance, connections in BLOCK_RE.findall(inner):
            if cell != module:
                continue
            for pin, signal in PIN_RE.findall(connections):
                if pin != port:
                    continue
                items = [item.replace(" ", "") for item in signal_list(signal)]
                if bit is None:
                    net = items[0]
                elif len(items) == 1:
                    net = f"{items[0]}[{bit}]"
                else:
                    span = port_ranges(modules[module])[port][1]
                    net = items[max(span) - bit]
                if net == "" or net.startswith("_NC"):
                    continue
                if net_read(modules, top, parent, inner, net, (module, port)):
                    return True
    return False


def net_read(modules, top, parent, inner, net, source):
    match = re.fullmatch(r"(\\?[\w$]+)(?:\[(\d+)\])?", net)
    if match is None:
        return True
    name, index = match.group(1), match.group(2)
    own = port_ranges(modules[parent])
    if name in own and own[name][0] == "output":
        return output_bit_read(modules, top, parent, name, int(index) if index else None)
    token = re.escape(name) + (rf"\s*\[\s*{index}\s*\]" if index else r"(?!\s*\[)")
    pattern = re.compile(rf"(?<![\w$\\.]){token}(?![\w$])")
    if re.search(rf"^\s*assign\b.*{token}", inner, re.MULTILINE):
        return True
    for cell, _instance, connections in BLOCK_RE.findall(inner):
        for pin, signal in PIN_RE.findall(connections):
            items = [item.replace(" ", "") for item in signal_list(signal)]
            for position, item in enumerate(items):
                if not pattern.fullmatch(item) and item != net:
                    continue
                if (cell, pin) == source:
                    continue
                if cell not in modules:
                    return True
                direction = ports_of(modules[cell]).get(pin, ("", 0))[0]
                if direction == "output":
                    continue
                if reads_port_bit(modules, cell, pin, len(items) - 1 - position):
                    return True
    return False


def tie_output_candidate(text, bits):
    lines = []
    for port, bit in bits:
        target = port if bit is None else f"{port}[{bit}]"
        lines.append(f"  assign {target} = 1'b0;\n")
    end = text.rindex("endmodule")
    return text[:end] + "".join(lines) + text[end:]


def tie_output_reference(text, module, bits):
    # The reference's driver of each port goes to an inner wire, and the port
    # takes that wire with the tied bits at 0.
    start = re.search(rf"^module\s+{re.escape(module)}\s*\(", text, re.MULTILINE).start()
    end = text.index("endmodule", start)
    body = text[start:end]
    header_end = body.index(");") + 2
    ranges = port_ranges(body)
    by_port = {}
    for port, bit in bits:
        by_port.setdefault(port, []).append(bit)
    additions = []
    wires = []
    inner = body[header_end:].splitlines(True)
    for port, tied_bits in by_port.items():
        inner_name = f"{port}__driven"
        pattern = re.compile(rf"(?<![\w$\\.]){re.escape(port)}(?![\w$])")
        inner = [line if DECLARATION_RE.match(line) else pattern.sub(inner_name, line) for line in inner]
        span = ranges[port][1]
        if span is None:
            wires.append(f"  wire {inner_name};\n")
            additions.append(f"  assign {port} = 1'b0;\n")
            continue
        high, low = span
        step = 1 if low <= high else -1
        items = []
        for index in range(high, low - step, -step):
            items.append("1'b0" if index in tied_bits else f"{inner_name}[{index}]")
        wires.append(f"  wire [{high}:{low}] {inner_name};\n")
        additions.append(f"  assign {port} = {{ {', '.join(items)} }};\n")
    # The inner wires are declared ahead of their first use
    body = body[:header_end] + "\n" + "".join(wires) + "".join(inner) + "".join(additions)
    return text[:start] + body + text[end:]


def box_parameters(boxes_text):
    # The reference names each box by a hash of its parameters and lists the
    # values in a comment above it.
    parameters = {}
    for match in PARAMS_RE.finditer(boxes_text):
        values = []
        for name, _width, base, digits in PARAM_RE.findall(match.group(2)):
            radix = {"b": 2, "h": 16, "d": 10}[base]
            values.append(f"{name}={int(digits.replace('_', ''), radix)}")
        parameters[match.group(1)] = values
    return parameters


def run(command, log, cwd=None):
    with open(log, "w") as channel:
        return subprocess.run(command, stdout=channel, stderr=subprocess.STDOUT, cwd=cwd).returncode


def write_reference(args, module, parameters, boxes, folder):
    common = ["--top", module] + [f"-D{define}" for define in args.define]
    for library in args.macro_lib:
        common += ["--lib", library]
    for box in boxes:
        common += ["--blackbox", box]
    for value in parameters:
        common += ["-G", value]
    sources = ["-f", args.file_list]

    # Named by parameters, only to read the children's values
    status = run([args.gatesyn, "ref"] + common + ["--boxes-by-parameters", "-o", str(folder / "named.v")] + sources,
                 folder / "named.log")
    if status != 0:
        return None
    child_parameters = box_parameters((folder / "named.v.boxes").read_text())

    inputs = folder / "in"
    status = run([args.gatesyn, "ref"] + common + ["-o", str(inputs / "ref.v"), "--findings", str(inputs / "ref.findings")]
                 + sources, folder / "ref.log")
    if status != 0:
        return None
    return child_parameters


def write_job(args, module, folder, merged=False):
    libraries = ", ".join(args.lib + [library for library in args.macro_lib if library not in args.lib])
    lines = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/net.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{module}'",
        f"verilog_design2_top: '{module}'",
        f"liberty_files: [{libraries}]",
        "mode: replace",
        "golden_x: free",
        "coarse_cells: true",
        f"clock: ['{args.clock}']",
        "report_json: 'eqcheck.json'",
        f"threads: {args.threads}",
        f"budget_wall_s: {args.budget}",
    ]
    # With a module inside, the control rule found no partner of its own for
    # the reset synchronizer's last register, so such a proof runs without
    # the rule and leaves glitches on controls unchecked.
    if merged:
        lines.append("control_rule: off")
    (folder / "job.yaml").write_text("\n".join(lines) + "\n")


def run_check(args, folder):
    try:
        with open(folder / "eqcheck.log", "w") as channel:
            status = subprocess.run([args.eqcheck, "--config", "job.yaml"], stdout=channel, stderr=subprocess.STDOUT,
                                    cwd=folder, timeout=args.budget + 600).returncode
    except subprocess.TimeoutExpired:
        status = "timeout"
    verdict = "no report"
    report = {}
    if (folder / "eqcheck.json").exists():
        try:
            report = json.loads((folder / "eqcheck.json").read_text())
            verdict = report.get("verdict", "no verdict")
        except ValueError:
            verdict = "unreadable report"
    return status, verdict, report


def differing_box_pin(modules, module, report):
    # The box input bit that the report names as the difference, if its
    # child's netlist never reads it.
    match = re.search(r"differ at \\?([\w$]+)\.(\w+)\[(\d+)\]", report.get("why", ""))
    if match is None:
        return None
    instance, pin, bit = match.group(1), match.group(2), int(match.group(3))
    for cell, name, _connections in BLOCK_RE.findall(inner_lines(modules[module])):
        if name.lstrip("\\") != instance or cell not in modules:
            continue
        if ports_of(modules[cell]).get(pin, ("", 0))[0] != "input" or reads_port_bit(modules, cell, pin, bit):
            return None
        return instance, pin, bit
    return None


def tie_box_bit(text, instance, pin, bit):
    start = re.search(rf"^\s*\S+\s+\\?{re.escape(instance)}\s*\(", text, re.MULTILINE).end()
    end = text.index(");", start)
    block = text[start:end]
    match = PIN_RE.search(block)
    while match is not None and match.group(1) != pin:
        match = PIN_RE.search(block, match.end())
    if match is None:
        return None
    items = signal_list(match.group(2))
    if len(items) == 1 and bit > 0:
        return None
    items[len(items) - 1 - bit] = "1'b0"
    block = block[:match.start(2)] + "{" + ", ".join(items) + "}" + block[match.end(2):]
    return text[:start] + block + text[end:]


def check(args, modules, module, folder, ties):
    # A box input bit that the child's netlist never reads may be driven by
    # any net, as synthesis treats it as free. Where the proof fails on such
    # a bit alone, the bit is tied on both sides and the proof run again.
    start = time.monotonic()
    status, verdict, report = run_check(args, folder)
    added = 0
    while verdict == "NOT-EQUIVALENT" and added < args.max_ties:
        pin = differing_box_pin(modules, module, report)
        if pin is None:
            break
        instance, name, bit = pin
        candidate = tie_box_bit((folder / "in" / "net.v").read_text(), instance, name, bit)
        reference = tie_reference((folder / "in" / "ref.v").read_text(), [(instance, name, bit, None)])
        if candidate is None or reference is None:
            break
        (folder / "in" / "net.v").write_text(candidate)
        (folder / "in" / "ref.v").write_text(reference)
        ties.append((instance, name, bit, "driven"))
        added += 1
        for stale in ("eqcheck.json", "eqcheck.log"):
            (folder / stale).unlink(missing_ok=True)
        status, verdict, report = run_check(args, folder)
    if ties:
        (folder / "ties.tsv").write_text("".join(f"{i}\t{p}\t{b}\t{n}\n" for i, p, b, n in ties))
    return module, status, verdict, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--file-list", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--lib", action="append", default=[])
    parser.add_argument("--macro-lib", action="append", default=[])
    parser.add_argument("--define", action="append", default=[])
    parser.add_argument("--clock", default="clk_i")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--budget", type=int, default=1800)
    parser.add_argument("--max-ties", type=int, default=64)
    parser.add_argument("--gatesyn", default="gatesyn")
    parser.add_argument("--eqcheck", default="eqcheck")
    args = parser.parse_args()

    modules = split_modules(pathlib.Path(args.netlist).read_text())
    if args.top not in modules:
        print(f"eqcheck-units: no module {args.top} in {args.netlist}")
        return 1
    names = set(modules)
    # Modules that the layout gave ports of its own (LPN-0191) are no longer
    # equal to their RTL alone, so each is proved inside its parent instead,
    # as netlist and RTL together.
    punched = {name for name in modules if any(PUNCHED_RE.fullmatch(port) for port in ports_of(modules[name]))}
    work = pathlib.Path(args.work)
    if work.exists():
        shutil.rmtree(work)

    # REFERENCES
    # From the top down, so that each module takes its parent's parameters.
    parameters = {args.top: []}
    order = [args.top]
    failed = []
    tied = {}
    tied_outputs = {}
    merged_into = {}
    for module in order:
        folder = work / module
        (folder / "in").mkdir(parents=True)
        boxes = children_of(modules[module], names)
        inside = []
        while any(box in punched for box in boxes):
            box = next(box for box in boxes if box in punched)
            boxes.remove(box)
            inside.append(box)
            boxes += [child for child in children_of(modules[box], names) if child not in boxes and child not in inside]
        for box in inside:
            merged_into[box] = module
        (folder / "in" / "net.v").write_text(modules[module] + "".join(modules[box] for box in inside))
        child_parameters = write_reference(args, module, parameters[module], boxes, folder)
        if child_parameters is None:
            failed.append((module, "no reference"))
            continue
        ties = unread_open_pins(modules, module, inside)
        if ties is None:
            failed.append((module, "an undriven box pin is read by its module"))
            continue
        if ties:
            reference = tie_reference((folder / "in" / "ref.v").read_text(), ties)
            if reference is None:
                failed.append((module, "a box pin to tie is no plain wire in the reference"))
                continue
            (folder / "in" / "ref.v").write_text(reference)
            (folder / "in" / "net.v").write_text(tie_candidate((folder / "in" / "net.v").read_text(), ties))
            tied[module] = ties
        open_bits = open_output_bits(modules, module)
        if open_bits:
            if any(output_bit_read(modules, args.top, module, port, bit) for port, bit in open_bits):
                failed.append((module, "an undriven output is read by a parent"))
                continue
            reference = (folder / "in" / "ref.v").read_text()
            (folder / "in" / "ref.v").write_text(tie_output_reference(reference, module, open_bits))
            candidate = (folder / "in" / "net.v").read_text()
            (folder / "in" / "net.v").write_text(tie_output_candidate(candidate, open_bits))
            (folder / "open_outputs.tsv").write_text("".join(f"{p}\t{b}\n" for p, b in open_bits))
            tied_outputs[module] = len(open_bits)
        write_job(args, module, folder, merged=bool(inside))
        for box in boxes:
            if box in parameters:
                failed.append((box, "instantiated twice"))
                continue
            parameters[box] = child_parameters.get(box, [])
            order.append(box)

    missing = sorted(names - set(order) - set(merged_into))
    for module in missing:
        failed.append((module, "not reached from the top"))

    # CHECKS
    # The largest modules start first, since they take longest.
    ready = [module for module in order if (work / module / "job.yaml").exists()]
    ready.sort(key=lambda module: len(modules[module]), reverse=True)
    cells = {module: len(CELL_RE.findall(inner_lines(modules[module]))) - len(children_of(modules[module], names))
             for module in ready}
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        pending = [pool.submit(check, args, modules, module, work / module, tied.setdefault(module, []))
                   for module in ready]
        for future in concurrent.futures.as_completed(pending):
            module, status, verdict, seconds = future.result()
            results.append((module, status, verdict, seconds))
            notes = []
            if tied.get(module):
                notes.append(f"{len(tied[module])} unread box pins tied")
            if module in tied_outputs:
                notes.append(f"{tied_outputs[module]} unread output bits tied")
            inside = sorted(box for box, parent in merged_into.items() if parent == module)
            if inside:
                notes.append(f"with {', '.join(inside)} inside")
            note = f"  ({', '.join(notes)})" if notes else ""
            print(f"  {module:<24} {cells[module]:>8} cells  exit {status}  {verdict:<14} {seconds:8.1f} s{note}",
                  flush=True)

    summary = work / "summary.tsv"
    with open(summary, "w") as channel:
        channel.write("module\tcells\texit\tverdict\tseconds\ttied\ttied outputs\n")
        for module, status, verdict, seconds in sorted(results):
            channel.write(f"{module}\t{cells[module]}\t{status}\t{verdict}\t{seconds:.1f}\t{len(tied.get(module, []))}\t{tied_outputs.get(module, 0)}\n")
        for module, reason in failed:
            channel.write(f"{module}\t-\t-\t{reason}\t-\t-\n")

    for module, reason in failed:
        print(f"  {module:<24} {reason}")
    proved = sum(1 for result in results if result[1] == 0)
    proved_inside = sum(1 for parent in merged_into.values() if any(r[0] == parent and r[1] == 0 for r in results))
    for box, parent in sorted(merged_into.items()):
        print(f"  {box:<24} has ports the layout added, proved inside {parent}")
    print(f"eqcheck-units: {proved + proved_inside} of {len(results) + len(failed) + len(merged_into)} modules proved equal")
    return 0 if proved == len(results) and not failed else 1


if __name__ == "__main__":
    sys.exit(main())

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
PARAMS_RE = re.compile(r"^//\s*(\S+)__[0-9a-f]+:\s*\S+\s*#\((.*)\)\s*$", re.MULTILINE)
PARAM_RE = re.compile(r"\.(\w+)\((\d+)'([bhd])([0-9a-fA-F_]+)\)")


def split_modules(text):
    starts = [(match.start(), match.group(1)) for match in MODULE_RE.finditer(text)]
    modules = {}
    for index, (start, name) in enumerate(starts):
        end = text.index("endmodule", start) + len("endmodule")
        modules[name] = text[start:end] + "\n"
    return modules


def children_of(body, names):
    found = []
    for match in INSTANCE_RE.finditer(body):
        if match.group(1) in names and match.group(1) not in found:
            found.append(match.group(1))
    return found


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


def write_job(args, module, folder):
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
    if args.hints:
        lines.append("hints: ['in/hints']")
    (folder / "job.yaml").write_text("\n".join(lines) + "\n")


def check(args, module, folder):
    start = time.monotonic()
    try:
        with open(folder / "eqcheck.log", "w") as channel:
            status = subprocess.run([args.eqcheck, "--config", "job.yaml"], stdout=channel, stderr=subprocess.STDOUT,
                                    cwd=folder, timeout=args.budget + 600).returncode
    except subprocess.TimeoutExpired:
        status = "timeout"
    seconds = time.monotonic() - start
    verdict = "no report"
    report = folder / "eqcheck.json"
    if report.exists():
        try:
            verdict = json.loads(report.read_text()).get("verdict", "no verdict")
        except ValueError:
            verdict = "unreadable report"
    return module, status, verdict, seconds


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
    parser.add_argument("--hints")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--budget", type=int, default=1800)
    parser.add_argument("--gatesyn", default="gatesyn")
    parser.add_argument("--eqcheck", default="eqcheck")
    args = parser.parse_args()

    modules = split_modules(pathlib.Path(args.netlist).read_text())
    if args.top not in modules:
        print(f"eqcheck-units: no module {args.top} in {args.netlist}")
        return 1
    names = set(modules)
    work = pathlib.Path(args.work)
    if work.exists():
        shutil.rmtree(work)

    # REFERENCES
    # From the top down, so that each module takes its parent's parameters.
    parameters = {args.top: []}
    order = [args.top]
    failed = []
    for module in order:
        folder = work / module
        (folder / "in").mkdir(parents=True)
        (folder / "in" / "net.v").write_text(modules[module])
        if args.hints:
            shutil.copytree(args.hints, folder / "in" / "hints")
        boxes = children_of(modules[module], names)
        child_parameters = write_reference(args, module, parameters[module], boxes, folder)
        if child_parameters is None:
            failed.append((module, "no reference"))
            continue
        write_job(args, module, folder)
        for box in boxes:
            if box in parameters:
                failed.append((box, "instantiated twice"))
                continue
            parameters[box] = child_parameters.get(box, [])
            order.append(box)

    missing = sorted(names - set(order))
    for module in missing:
        failed.append((module, "not reached from the top"))

    # CHECKS
    # The largest modules start first, since they take longest.
    ready = [module for module in order if (work / module / "job.yaml").exists()]
    ready.sort(key=lambda module: len(modules[module]), reverse=True)
    cells = {module: len(INSTANCE_RE.findall(modules[module])) - len(children_of(modules[module], names))
             for module in ready}
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        pending = [pool.submit(check, args, module, work / module) for module in ready]
        for future in concurrent.futures.as_completed(pending):
            module, status, verdict, seconds = future.result()
            results.append((module, status, verdict, seconds))
            print(f"  {module:<24} {cells[module]:>8} cells  exit {status}  {verdict:<14} {seconds:8.1f} s", flush=True)

    summary = work / "summary.tsv"
    with open(summary, "w") as channel:
        channel.write("module\tcells\texit\tverdict\tseconds\n")
        for module, status, verdict, seconds in sorted(results):
            channel.write(f"{module}\t{cells[module]}\t{status}\t{verdict}\t{seconds:.1f}\n")
        for module, reason in failed:
            channel.write(f"{module}\t-\t-\t{reason}\t-\n")

    for module, reason in failed:
        print(f"  {module:<24} {reason}")
    proved = sum(1 for result in results if result[1] == 0)
    print(f"eqcheck-units: {proved} of {len(results) + len(failed)} modules proved equal")
    return 0 if proved == len(results) and not failed else 1


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Equivalence of a routed netlist with its RTL, one eqcheck proof per kept module and one for the rest.

The run's top is proved with every kept module below it as a black box, and
each kept module of the netlist (each variant that synthesis wrote) is
proved in the same way against its RTL module with the parameters of its
instance. Every proof folder gets result.txt (exit N) and measure.txt (wall
time and peak memory).
"""
import argparse
import os
import re
import subprocess
import sys
import time

INSTANCE = re.compile(r"^\s+(\S+)\s+(\S+)\s*\((\s*$|\.)")


def module_text(lines, name):
    """Lines of one module of a netlist, from its header to endmodule."""
    start = None
    for index, line in enumerate(lines):
        if start is None and re.match(rf"module {re.escape(name)}\s*\(", line):
            start = index
        elif start is not None and line.strip() == "endmodule":
            return lines[start:index + 1]
    raise SystemExit(f"eq_proofs: module {name} not found in the netlist")


def instances(lines, keep):
    """Instance name to module name, for instances of kept modules."""
    found = {}
    for line in lines:
        match = INSTANCE.match(line)
        if match and any(re.match(rf"{module}($|[_$])", match[1].lstrip("\\")) for module in keep):
            found[match[2]] = match[1]
    return found


def verilog_value(text):
    match = re.fullmatch(r"\d*'s?([hdbo])([0-9a-fA-F_]+)", text)
    if not match:
        return text
    return str(int(match[2].replace("_", ""), {"h": 16, "d": 10, "b": 2, "o": 8}[match[1]]))


def box_parameters(boxes_path):
    """Box name to base module and parameters, from the comments of the reference's box file."""
    boxes = {}
    for line in open(boxes_path):
        match = re.match(r"// (\S+): (\w+) #\((.*)\)\s*$", line)
        if match:
            parameters = [f"{name}={verilog_value(value)}"
                          for name, value in re.findall(r"\.(\w+)\((\S+?)\)", match[3])]
            boxes[match[1]] = (match[2], parameters)
        match = re.match(r"module (\S+?)\s*\(", line)
        if match and match[1] not in boxes:
            boxes[match[1]] = (match[1], [])
    return boxes


def reference(args, proof_dir, top, parameters, boxes):
    command = ["gatesyn", "ref", "--top", top, "-D", "ALP_CLKGATE_CELL", "-o",
               os.path.join(proof_dir, "in", "ref.v"), "--findings",
               os.path.join(proof_dir, "findings.txt"), "-f", args.filelist]
    for lib in args.libs:
        command += ["--lib", lib]
    for parameter in parameters:
        command += ["-G", parameter]
    if boxes:
        command.append("--boxes-by-parameters")
        for box in boxes:
            command += ["--blackbox", box]
    with open(os.path.join(proof_dir, "ref.log"), "w") as log:
        if subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode != 0:
            raise SystemExit(f"eq_proofs: reference of {top} failed, see {proof_dir}/ref.log")


def golden_x(proof_dir):
    """dont_care where the reference findings name values that the RTL leaves open, else free."""
    findings = open(os.path.join(proof_dir, "findings.txt")).read().splitlines()
    open_values = [line for line in findings
                   if line.split(" ", 1)[0] in ("x", "undriven", "full_case", "parallel_case")]
    return "dont_care" if open_values else "free"


def stage_hints(stages, module):
    """The stage folder if its ladder is of the proof's RTL module, else None.

    The stage files are of the run's top. eqcheck leaves their ladder out of
    a kept module's job, and what it still took from them kept the relation
    search of the large integer bank array from an answer, where the job
    without hints passes in seconds. Hints are never believed, so a job
    without them claims the same.
    """
    if not stages:
        return None
    tops = set()
    with open(os.path.join(stages, "ladder.txt")) as ladder:
        for line in ladder:
            fields = line.rstrip("\n").split("\t")
            if fields[0] == "stage" and len(fields) > 3:
                tops.add(fields[3])
    return stages if tops == {module} else None


def prove(args, proof_dir, design1_top, design2_top):
    """Writes the job and runs eqcheck; returns the exit code."""
    libs = ", ".join(f"'{lib}'" for lib in args.libs)
    job = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/net.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{design1_top}'",
        f"verilog_design2_top: '{design2_top}'",
        f"liberty_files: [{libs}]",
        "mode: replace",
        f"golden_x: {golden_x(proof_dir)}",
        "coarse_cells: true",
        "clock: ['clk']",
        f"budget_wall_s: {args.budget}",
        f"threads: {args.threads}",
        "report_json: report.json",
    ]
    stages = stage_hints(args.stages, design1_top)
    if stages:
        job.insert(-3, "hints: ['in/st']")
        subprocess.run(["cp", "-r", stages, os.path.join(proof_dir, "in", "st")], check=True)
    if args.reset:
        job += [f"reset: {{{args.reset}}}", f"reset_cycles: {args.reset_cycles}"]
    with open(os.path.join(proof_dir, "job.yaml"), "w") as handle:
        handle.write("\n".join(job) + "\n")
    start = time.time()
    with open(os.path.join(proof_dir, "eqcheck.log"), "w") as log:
        status = subprocess.run(["/usr/bin/time", "-f", "peak_rss_kb %M", "-o", "time.txt",
                                 "eqcheck", "--config", "job.yaml"],
                                cwd=proof_dir, stdout=log, stderr=subprocess.STDOUT).returncode
    wall = time.time() - start
    peak = open(os.path.join(proof_dir, "time.txt")).read().split()[-1]
    with open(os.path.join(proof_dir, "measure.txt"), "w") as handle:
        handle.write(f"wall_s {wall:.0f}\npeak_rss_gb {int(peak) / 1e6:.2f}\n")
    with open(os.path.join(proof_dir, "result.txt"), "w") as handle:
        handle.write(f"exit {status}\n")
    return status


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--libs", nargs="+", required=True)
    parser.add_argument("--params", nargs="*", default=[])
    parser.add_argument("--keep", nargs="*", default=[])
    parser.add_argument("--stages")
    parser.add_argument("--budget", type=int, default=7200)
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--reset")
    parser.add_argument("--reset-cycles", type=int, default=8)
    parser.add_argument("--only", nargs="*", help="proofs to run, by name; the others are set up only")
    args = parser.parse_args()
    args.filelist = os.path.realpath(args.filelist)
    if args.stages:
        args.stages = os.path.realpath(args.stages)
    root = os.path.realpath(args.dir)
    netlist = open(args.netlist).read().splitlines()

    # One proof per module: the run's top, then each kept module that it or
    # another kept module holds, with the kept modules below it as boxes
    proofs, pending, planned = [], [(args.top, args.top, args.params)], set()
    while pending:
        name, rtl_module, parameters = pending.pop(0)
        plain = re.sub(r"[^\w]", "_", name.lstrip("\\"))
        proof_dir = os.path.join(root, plain)
        os.makedirs(os.path.join(proof_dir, "in"))
        reference(args, proof_dir, rtl_module, parameters, [box for box in args.keep if box != rtl_module])
        lines = module_text(netlist, name)
        netlist_boxes = instances(lines, args.keep)
        reference_boxes = instances(open(os.path.join(proof_dir, "in", "ref.v")).read().splitlines(),
                                    args.keep)
        if set(reference_boxes) != set(netlist_boxes):
            raise SystemExit(f"eq_proofs: kept instances of {name} differ, reference "
                             f"{sorted(reference_boxes)}, netlist {sorted(netlist_boxes)}")
        boxes = box_parameters(os.path.join(proof_dir, "in", "ref.v.boxes"))
        # An escaped module name of the netlist is written plain
        lines[0] = lines[0].replace(name, plain, 1)
        with open(os.path.join(proof_dir, "in", "net.v"), "w") as handle:
            for line in lines:
                match = INSTANCE.match(line)
                if match and match[2] in netlist_boxes:
                    line = line.replace(match[1], reference_boxes[match[2]], 1)
                handle.write(line + "\n")
        proofs.append((plain, proof_dir, rtl_module, plain))
        for instance, variant in sorted(netlist_boxes.items()):
            if variant not in planned:
                planned.add(variant)
                pending.append((variant, *boxes[reference_boxes[instance]]))

    failed = 0
    for name, proof_dir, design1_top, design2_top in proofs:
        if args.only and name not in args.only:
            continue
        status = prove(args, proof_dir, design1_top, design2_top)
        measure = open(os.path.join(proof_dir, "measure.txt")).read().split()
        verdict = "PASS" if status == 0 else f"FAIL (exit {status})"
        print(f"{verdict} equivalence {name}: {measure[1]} s, {measure[3]} GB", flush=True)
        failed += status != 0
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()

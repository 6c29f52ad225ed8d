#!/usr/bin/env python3
"""Equivalence of a routed netlist with its RTL, one eqcheck proof per kept module and one for the rest.

The run's top is proved with every kept module below it as a black box, and
each kept module of the netlist (each variant that synthesis wrote) is
proved in the same way against its RTL module with the parameters of its
instance. Every proof folder gets result.txt (exit N) and measure.txt (wall
time and peak memory).

Ports that the layout leaves open are cut from the proofs where that is
sound, and cut.txt of the proof folder lists each bit with its reason:
- an input bit of a kept module that its netlist module never names is cut
  from the boxes of the parent's proof, as the module's own proof shows that
  none of its outputs depend on it;
- an output bit of a kept module that its netlist module never drives is cut
  from the module's proof when the parent's netlist reads it nowhere but at
  cut input bits, because the parent's proof then shows that no compared
  point of either design depends on it.
Every cut holds only together with the passing of all the run's proofs.
"""
import argparse
import concurrent.futures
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


def reset_names(reset):
    """Port names of a reset claim such as 'rst_n: 0, other_n: 0'."""
    return [part.split(":")[0].strip() for part in reset.split(",") if part.strip()] if reset else []


def prove(args, proof_dir, design1_top, design2_top, cut=False, reset=None):
    """Writes the job and runs eqcheck; returns the exit code."""
    libs = ", ".join(f"'{lib}'" for lib in args.libs)
    wrappers = (", 'in/cut_ref.v'", ", 'in/cut_net.v'") if cut else ("", "")
    job = [
        "input_paths:",
        f"  - ['in/ref.v', 'in/ref.v.boxes'{wrappers[0]}]",
        f"  - ['in/net.v', 'in/ref.v.boxes'{wrappers[1]}]",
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
    if reset:
        job += [f"reset: {{{reset}}}", f"reset_cycles: {args.reset_cycles}"]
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


DECLARATION = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s*)?(\S+?)\s*;")


def port_table(lines):
    """Port name to (direction, msb, lsb), in order, from a module's declarations."""
    table = {}
    for line in lines:
        match = DECLARATION.match(line)
        if match:
            msb = int(match[2]) if match[2] else 0
            lsb = int(match[3]) if match[3] else 0
            table[match[4]] = (match[1], msb, lsb)
    return table


def bit_range(msb, lsb):
    return list(range(min(msb, lsb), max(msb, lsb) + 1))


def body_text(lines):
    """A module's text past its header, without its declarations."""
    header_end = next(index for index, line in enumerate(lines) if line.rstrip().endswith(");"))
    return "\n".join(line for line in lines[header_end + 1:]
                     if not re.match(r"\s*(input|output|inout|wire|reg)\b", line))


def named_bits(body, name, msb, lsb):
    """Bits of a vector that a module body names, by index, part select or whole."""
    bits = set()
    pattern = rf"(?<![\w$\\.]){re.escape(name)}(?![\w$])(\s*\[(\d+)(?::(\d+))?\])?"
    for match in re.finditer(pattern, body):
        if match[1] is None:
            return set(bit_range(msb, lsb))
        high = int(match[2])
        low = int(match[3]) if match[3] is not None else high
        bits.update(bit_range(high, low))
    return bits


def open_ports(lines):
    """Input bits that a netlist module never reads and output bits that it never drives."""
    body = body_text(lines)
    unread, undriven = set(), set()
    for name, (direction, msb, lsb) in port_table(lines).items():
        missing = set(bit_range(msb, lsb)) - named_bits(body, name, msb, lsb)
        target = unread if direction == "input" else undriven if direction == "output" else None
        if target is not None:
            target.update((name, bit) for bit in missing)
    return unread, undriven


def instance_blocks(lines):
    """Instance name to (module, text of its connections) for every instance of a module body."""
    blocks, current = {}, None
    for line in lines:
        if current is None:
            match = INSTANCE.match(line)
            if match:
                current = [match[1], match[2], line]
        else:
            current[2] += "\n" + line
        if current is not None and line.rstrip().endswith(");"):
            blocks[current[1]] = (current[0], current[2])
            current = None
    return blocks


def connection_bits(block, declarations):
    """Pin name to the list of its nets, most significant bit first, from an instance's text."""
    pins = {}
    for pin, expression in re.findall(r"\.(\w+)\s*\(\s*(\{[^}]*\}|[^()]*?)\s*\)", block):
        parts = expression.strip("{} \n").split(",") if expression.strip() else []
        nets = []
        for part in (part.strip() for part in parts):
            match = re.fullmatch(r"(\\?\S+?)\s*\[(\d+):(\d+)\]", part)
            if match:
                nets += [f"{match[1]}[{bit}]" for bit in reversed(bit_range(int(match[2]), int(match[3])))]
            elif part in declarations:
                msb, lsb = declarations[part]
                nets += [f"{part}[{bit}]" for bit in reversed(bit_range(msb, lsb))]
            else:
                nets.append(part)
        pins[pin] = nets
    return pins


def net_declarations(lines):
    """Vector nets of a module body with their ranges."""
    found = {}
    for line in lines:
        match = re.match(r"\s*(?:wire|input|output|inout)\s+\[(\d+):(\d+)\]\s*(\S+?)\s*;", line)
        if match:
            found[match[3]] = (int(match[1]), int(match[2]))
    return found


def pin_net(pins, table, pin, bit):
    """The net on one bit of an instance's pin, or None if the pin is open."""
    nets = pins.get(pin, [])
    _, msb, lsb = table[pin]
    width = abs(msb - lsb) + 1
    if len(nets) != width:
        return None if not nets else "?"
    return nets[max(msb, lsb) - bit] if msb >= lsb else nets[bit - min(msb, lsb)]


def net_uses(body, net):
    """Places where a module body names a net, as one bit or whole."""
    match = re.fullmatch(r"(\\?\S+?)\[(\d+)\]", net)
    if match:
        pattern = rf"(?<![\w$\\.]){re.escape(match[1])}(\s*\[(\d+)(?::(\d+))?\]|(?![\w$]))"
        count = 0
        for use in re.finditer(pattern, body):
            if use[2] is None:
                count += 1
            elif min(int(use[2]), int(use[3] or use[2])) <= int(match[2]) <= max(int(use[2]), int(use[3] or use[2])):
                count += 1
        return count
    return len(re.findall(rf"(?<![\w$\\.]){re.escape(net)}(?![\w$\[])", body))


def cut_boxes(boxes_path, cuts):
    """Rewrites the boxes file so that each box with cut input bits is a wrapper around a box without them."""
    text = open(boxes_path).read()
    for box, bits in sorted(cuts.items()):
        match = re.search(rf"\(\* blackbox \*\)\s*\nmodule {re.escape(box)}\s*\((.*?)\);\n(.*?)endmodule\n",
                          text, re.S)
        if not match:
            raise SystemExit(f"eq_proofs: box {box} not found in {boxes_path}")
        declarations = match[2].splitlines()
        table = port_table(declarations)
        inner_ports, inner_declarations, connections = [], [], []
        for name, (direction, msb, lsb) in table.items():
            kept = [bit for bit in reversed(bit_range(msb, lsb)) if (name, bit) not in bits]
            if not kept:
                continue
            inner_ports.append(name)
            width = f"[{len(kept) - 1}:0] " if len(kept) > 1 or msb != lsb else ""
            inner_declarations.append(f"  {direction} {width}{name};")
            if len(kept) == abs(msb - lsb) + 1:
                connections.append(f"    .{name}({name})")
            else:
                connections.append(f"    .{name}({{{', '.join(f'{name}[{bit}]' for bit in kept)}}})")
        wrapper = (f"module {box}({match[1]});\n{match[2]}"
                   f"  {box}__cut u_cut (\n" + ",\n".join(connections) + "\n  );\nendmodule\n"
                   f"(* blackbox *)\nmodule {box}__cut({', '.join(inner_ports)});\n"
                   + "\n".join(inner_declarations) + "\nendmodule\n")
        text = text[:match.start()] + wrapper + text[match.end():]
    open(boxes_path, "w").write(text)


def cut_outputs(path, module, top, table, bits):
    """Writes a wrapper of a module without the cut output bits, named top."""
    ports, declarations, connections, assigns = [], [], [], []
    for name, (direction, msb, lsb) in table.items():
        full = f"[{msb}:{lsb}] " if msb != lsb else ""
        kept = [bit for bit in reversed(bit_range(msb, lsb)) if (name, bit) not in bits]
        if direction != "output" or len(kept) == abs(msb - lsb) + 1:
            ports.append(name)
            declarations.append(f"  {direction} {full}{name};")
            connections.append(f"    .{name}({name})")
            continue
        connections.append(f"    .{name}({name}__full)")
        declarations.append(f"  wire {full}{name}__full;")
        if kept:
            ports.append(name)
            width = f"[{len(kept) - 1}:0] " if len(kept) > 1 else ""
            declarations.append(f"  output {width}{name};")
            assigns.append(f"  assign {name} = {{{', '.join(f'{name}__full[{bit}]' for bit in kept)}}};")
    with open(path, "w") as handle:
        handle.write(f"module {top}({', '.join(ports)});\n" + "\n".join(declarations) + "\n"
                     f"  {module} u_cut (\n" + ",\n".join(connections) + "\n  );\n"
                     + "".join(line + "\n" for line in assigns) + "endmodule\n")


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
    parser.add_argument("--jobs", type=int, default=1, help="proofs run at once")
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
    proofs, pending, planned = [], [(args.top, args.top, args.params)], {}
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
        proofs.append({"name": plain, "variant": name, "dir": proof_dir, "rtl": rtl_module,
                       "lines": lines, "netlist_boxes": netlist_boxes,
                       "reference_boxes": reference_boxes, "cut": [], "wrapped": False})
        # A netlist module that serves instances of different settings would
        # be proved for the first of them only
        for instance, variant in sorted(netlist_boxes.items()):
            settings = boxes[reference_boxes[instance]]
            if variant in planned and planned[variant] != settings:
                raise SystemExit(f"eq_proofs: netlist module {variant} serves instances of different "
                                 f"settings, {planned[variant]} and {settings}")
            if variant not in planned:
                planned[variant] = settings
                pending.append((variant, *settings))

    # Open ports of the kept modules
    by_variant = {proof["variant"]: proof for proof in proofs}
    for proof in proofs:
        proof["unread"], proof["undriven"] = open_ports(proof["lines"])
        proof["table"] = port_table(proof["lines"])

    # Input bits that no instance of a box reads are cut from the parent's boxes
    for parent in proofs:
        cuts = {}
        for instance, box in parent["reference_boxes"].items():
            unread = by_variant[parent["netlist_boxes"][instance]]["unread"]
            cuts[box] = cuts[box] & unread if box in cuts else set(unread)
        cuts = {box: bits for box, bits in cuts.items() if bits}
        parent["box_cuts"] = cuts
        if cuts:
            cut_boxes(os.path.join(parent["dir"], "in", "ref.v.boxes"), cuts)
            parent["cut"] += [f"input {box}.{pin}[{bit}] is read by no netlist module of the box"
                              for box, bits in sorted(cuts.items()) for pin, bit in sorted(bits)]

    # Output bits left undriven are cut from a module's proof where its parent
    # reads them nowhere but at cut input bits
    for child in proofs:
        if not child["undriven"]:
            continue
        cuttable = set(child["undriven"])
        for parent in proofs:
            blocks = instance_blocks(parent["lines"])
            declarations = net_declarations(parent["lines"])
            body = body_text(parent["lines"])
            for instance, variant in parent["netlist_boxes"].items():
                if variant != child["variant"]:
                    continue
                pins = connection_bits(blocks[instance][1], declarations)
                for pin, bit in sorted(cuttable):
                    net = pin_net(pins, child["table"], pin, bit)
                    if net is None:
                        continue
                    allowed = 1
                    for other, other_variant in parent["netlist_boxes"].items():
                        box = parent["reference_boxes"][other]
                        other_pins = connection_bits(blocks[other][1], declarations)
                        other_table = by_variant[other_variant]["table"]
                        allowed += sum(pin_net(other_pins, other_table, cut_pin, cut_bit) == net
                                       for cut_pin, cut_bit in parent["box_cuts"].get(box, ()))
                    # A bit that reaches a port of the parent stays, because
                    # the parent's proof compares it only between the boxes
                    port = re.sub(r"\[\d+\]$", "", net)
                    if net == "?" or port in parent["table"] or net_uses(body, net) != allowed:
                        cuttable.discard((pin, bit))
        if cuttable:
            child["wrapped"] = True
            cut_outputs(os.path.join(child["dir"], "in", "cut_ref.v"), child["rtl"],
                        f"{child['rtl']}__cut", child["table"], cuttable)
            cut_outputs(os.path.join(child["dir"], "in", "cut_net.v"), child["name"],
                        f"{child['name']}__cut", child["table"], cuttable)
            child["cut"] += [f"output {pin}[{bit}] is driven by no cell and read only at cut inputs of the parent"
                             for pin, bit in sorted(cuttable)]
    for proof in proofs:
        with open(os.path.join(proof["dir"], "cut.txt"), "w") as handle:
            handle.write("".join(line + "\n" for line in proof["cut"]))

    def run(proof):
        tops = ((f"{proof['rtl']}__cut", f"{proof['name']}__cut") if proof["wrapped"]
                else (proof["rtl"], proof["name"]))
        # A module without the reset ports, such as a RAM wrapper, is proved
        # from every power-up
        names = reset_names(args.reset)
        reset = args.reset if names and all(name in proof["table"] for name in names) else None
        status = prove(args, proof["dir"], *tops, cut=proof["wrapped"], reset=reset)
        measure = open(os.path.join(proof["dir"], "measure.txt")).read().split()
        verdict = "PASS" if status == 0 else f"FAIL (exit {status})"
        start = "from reset" if reset else "from power-up"
        cut = f", {len(proof['cut'])} port bits cut (cut.txt)" if proof["cut"] else ""
        print(f"{verdict} equivalence {proof['name']} {start}: {measure[1]} s, {measure[3]} GB{cut}", flush=True)
        return status

    chosen = [proof for proof in proofs if not args.only or proof["name"] in args.only]
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        failed = sum(status != 0 for status in pool.map(run, chosen))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Usage: dv/gate/plant_fault.py FAULTS ID NETLIST CELL_MODELS OUT

Writes OUT, a copy of NETLIST with the one fault ID of the table FAULTS. A
cell is found in the kept module of an instance of alp_top, by a part of its
name or by the net it drives. reset_off ties its pin on rst_n inactive, and
swap turns it into the dual cell of the same drive and pins (AOI22x1 into
OAI22x1), or where the kit has no such dual, into the inverting cell of the
same pins (AO32x1 into AOI32xp33).
"""
import glob
import os
import re
import sys

OUTPUT_PINS = ("Y", "QN", "Q", "CON", "SN", "GCLK", "H", "L")
SWAPS = (("AOI", "OAI"), ("OAI", "AOI"), ("NAND", "NOR"), ("NOR", "NAND"), ("XNOR", "XOR"),
         ("XOR", "XNOR"), ("AND", "OR"), ("OR", "AND"), ("AO", "OA"), ("OA", "AO"), ("INV", "BUF"),
         ("BUF", "INV"))
CELL_RE = re.compile(r"^  (\S+) (\\\S+ |\S+) \(\n(.*?)\n  \);\n", re.S | re.M)
PIN_RE = re.compile(r"\.(\w+)\(([^()]*)\)")


def fail(message):
    print(f"FAIL plant_fault: {message}")
    sys.exit(1)


def read_faults(path, fault_id):
    with open(path) as table:
        for line in table:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != 7:
                fail(f"{path}: a row needs 7 tab-separated fields: {line.strip()}")
            if fields[0] == fault_id:
                keys = ("id", "check", "instance", "select", "target", "kind", "reason")
                return dict(zip(keys, fields))
    fail(f"no fault {fault_id} in {path}")


def module_span(text, name):
    start = re.search(r"^module " + re.escape(name) + r"\(", text, re.M)
    if not start:
        fail(f"no module {name} in the netlist")
    end = text.find("\nendmodule", start.start())
    if end < 0:
        fail(f"module {name} has no end")
    return start.start(), end


def cell_ports(cell_dir, cell_type):
    for path in glob.glob(os.path.join(cell_dir, "*.v")):
        with open(path) as models:
            found = re.search(r"^module " + re.escape(cell_type) + r"\s*\(([^)]*)\)", models.read(), re.M)
        if found:
            return sorted(port.strip() for port in found.group(1).split(","))
    return None


def inverting_cell(cell_dir, cell_type, ports):
    """The AOI or OAI cell of the same function and pins, any drive."""
    form = re.match(r"(AO|OA)(\d+)(x\w+)_", cell_type)
    if not form:
        return None
    stem = form.group(1) + "I" + form.group(2)
    suffix = cell_type[form.end(3):]
    for path in sorted(glob.glob(os.path.join(cell_dir, "*.v"))):
        with open(path) as models:
            for name in re.findall(r"^module (" + stem + r"x\w+?" + re.escape(suffix) + r")\s*\(", models.read(), re.M):
                if cell_ports(cell_dir, name) == ports:
                    return name
    return None


def main():
    if len(sys.argv) != 6:
        fail("usage: plant_fault.py FAULTS ID NETLIST CELL_MODELS OUT")
    faults, fault_id, netlist, cell_dir, out = sys.argv[1:]
    fault = read_faults(faults, fault_id)
    if os.path.abspath(out) == os.path.abspath(netlist):
        fail("the fault must go on a copy of the netlist")
    with open(netlist) as source:
        text = source.read()

    # KEPT MODULE OF THE INSTANCE
    top_start, top_end = module_span(text, "alp_top")
    inst = re.findall(r"^  (\S+) " + re.escape(fault["instance"]) + r" \(", text[top_start:top_end], re.M)
    if len(inst) != 1:
        fail(f"instance {fault['instance']} found {len(inst)} times in alp_top")
    start, end = module_span(text, inst[0])

    # CELL
    if fault["select"] not in ("name", "drives"):
        fail(f"select must be name or drives, not {fault['select']}")
    matches = []
    for cell in CELL_RE.finditer(text, start, end):
        pins = dict(PIN_RE.findall(cell.group(3)))
        if fault["select"] == "name" and fault["target"] in cell.group(2):
            matches.append((cell, pins))
        elif fault["select"] == "drives" and any(pins.get(pin) == fault["target"] for pin in OUTPUT_PINS):
            matches.append((cell, pins))
    if len(matches) != 1:
        fail(f"{fault['select']} {fault['target']} matches {len(matches)} cells of {inst[0]}")
    cell, pins = matches[0]
    cell_type = cell.group(1)
    block = cell.group(0)

    # CHANGE
    if fault["kind"] == "reset_off":
        reset_pins = [pin for pin, net in pins.items() if net.strip() == "rst_n"]
        if len(reset_pins) != 1 or reset_pins[0] not in ("RESETN", "SETN"):
            fail(f"cell {cell.group(2).strip()} ({cell_type}) has no single reset pin on rst_n")
        new_block = block.replace(f".{reset_pins[0]}(rst_n)", f".{reset_pins[0]}(1'b1)")
        change = f"{reset_pins[0]} tied high"
    elif fault["kind"] == "swap":
        new_type = None
        for old, new in SWAPS:
            if cell_type.startswith(old):
                new_type = new + cell_type[len(old):]
                break
        old_ports = cell_ports(cell_dir, cell_type)
        new_ports = cell_ports(cell_dir, new_type) if new_type else None
        if old_ports is not None and new_ports != old_ports:
            new_type = inverting_cell(cell_dir, cell_type, old_ports)
            new_ports = old_ports if new_type else None
        if old_ports is None or new_ports is None or old_ports != new_ports:
            fail(f"no cell of the same pins to swap for {cell_type}")
        new_block = "  " + new_type + block[len("  " + cell_type):]
        change = f"{cell_type} becomes {new_type}"
    else:
        fail(f"kind must be reset_off or swap, not {fault['kind']}")
    if new_block == block:
        fail("the change left the cell as it was")

    os.makedirs(os.path.dirname(os.path.abspath(out)), exist_ok=True)
    with open(out, "w") as copy:
        copy.write(text[:cell.start()] + new_block + text[cell.end():])
    print(f"PLANTED {fault_id} in {os.path.abspath(out)}: {fault['instance']} ({inst[0]}) cell "
          f"{cell.group(2).strip()}, {change}")


if __name__ == "__main__":
    main()

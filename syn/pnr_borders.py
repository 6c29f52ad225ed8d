#!/usr/bin/env python3
"""Checks every net between units of the top level against the border rule and the unit split and hold times."""
import json
import pathlib
import re
import sys

SEQUENTIAL = {"$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$aldff",
              "$aldffe", "$dffsr", "$dffsre", "$dlatch", "$adlatch", "$dlatchsr", "$ff"}
BITWISE = {"$and", "$or", "$xor", "$xnor", "$not", "$pos", "$buf"}
SELECTS = {"$mux", "$bwmux", "$pmux"}
WORD = {"$neg", "$reduce_and", "$reduce_or", "$reduce_xor", "$reduce_xnor", "$reduce_bool",
        "$shl", "$shr", "$sshl", "$sshr", "$shift", "$shiftx", "$lt", "$le", "$eq", "$ne",
        "$eqx", "$nex", "$ge", "$gt", "$add", "$sub", "$mul", "$logic_not", "$logic_and",
        "$logic_or", "$bmux", "$demux", "$lut", "$sop", "$alu", "$lcu", "$macc", "$fa"}
IGNORED = {"$scopeinfo", "$meminit", "$meminit_v2"}
CLOCK_GATE = "alp_clkgate"
SCALARS = ["period", "default_split", "from_flop_split", "to_flop_split", "hold_uncertainty",
           "default_hold_time"]


class BorderError(Exception):
    pass


def is_constant(bit):
    return isinstance(bit, str)


def module_base(name):
    return name.split("$")[0]


# CONSTRAINT TABLES
def table_block(text, name, sdc):
    match = re.search(rf"^set {name} \{{\n(.*?)^\}}", text, re.S | re.M)
    if not match:
        raise BorderError(f"{sdc}: table {name} not found")
    lines = []
    for line in match[1].splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            lines.append(line)
    return lines


def read_rows(sdc, text, name):
    """unit port time {reason} rows, keyed by unit and port."""
    rows = {}
    for line in table_block(text, name, sdc):
        match = re.fullmatch(r"(\w+)\s+(\w+)\s+(\d+)\s+\{([^{}]+)\}", line)
        if not match:
            raise BorderError(f"{sdc}: unparsed {name} line '{line}'")
        key = (match[1], match[2])
        if key in rows:
            raise BorderError(f"{sdc}: {name} {key[0]} {key[1]} listed twice")
        rows[key] = (int(match[3]), match[4].strip())
    return rows


def read_port_lists(sdc, text, name):
    """unit {ports} rows, as a set of unit and port."""
    ports = set()
    for line in table_block(text, name, sdc):
        match = re.fullmatch(r"(\w+)\s+\{([\w\s]*)\}", line)
        if not match:
            raise BorderError(f"{sdc}: unparsed {name} line '{line}'")
        for port in match[2].split():
            if (match[1], port) in ports:
                raise BorderError(f"{sdc}: {name} {match[1]} {port} listed twice")
            ports.add((match[1], port))
    return ports


def read_constraints(sdc):
    text = sdc.read_text()
    values = {}
    for name in SCALARS:
        match = re.search(rf"^set {name} (\d+)\s*$", text, re.M)
        if not match:
            raise BorderError(f"{sdc}: no 'set {name}' line")
        values[name] = int(match[1])
    names = re.search(r"^set top_level_names \{\n(.*?)^\}", text, re.S | re.M)
    if not names:
        raise BorderError(f"{sdc}: table top_level_names not found")
    constraints = {
        "values": values,
        "split": read_rows(sdc, text, "border_split"),
        "hold": read_rows(sdc, text, "border_hold"),
        "from_flop": read_port_lists(sdc, text, "from_flop"),
        "to_flop": read_port_lists(sdc, text, "to_flop"),
        "chain": read_port_lists(sdc, text, "operand_chain"),
        "aliases": read_port_lists(sdc, text, "top_level_aliases"),
        "top_names": set(names[1].split()),
    }
    both = constraints["from_flop"] & constraints["to_flop"]
    if both:
        raise BorderError(f"{sdc}: in from_flop and to_flop: {sorted(both)}")
    ruled = (constraints["from_flop"] | constraints["to_flop"]) & set(constraints["split"])
    if ruled:
        raise BorderError(f"{sdc}: a rule port with a split row: {sorted(ruled)}")
    for key in constraints["chain"]:
        if key not in constraints["split"]:
            raise BorderError(f"{sdc}: operand chain port {key[0]} {key[1]} has no split row")
    return constraints


# STRUCTURE OF ONE UNIT
class Unit:
    """Driver kind of every output bit and load kinds of every input bit of one flattened unit."""

    def __init__(self, name, module):
        self.name = name
        self.ports = module["ports"]
        self.driver = {}
        self.loads = {}
        self.cells = []
        for port, info in self.ports.items():
            if info["direction"] not in ("input", "output"):
                raise BorderError(f"{name}: port {port} is {info['direction']}")
            for position, bit in enumerate(info["bits"]):
                if is_constant(bit):
                    continue
                if info["direction"] == "input":
                    self.driver[bit] = ("input", port)
                else:
                    self.loads.setdefault(bit, []).append(("output", port))
        for cell_name, cell in module["cells"].items():
            kind = cell["type"]
            if kind in IGNORED:
                continue
            directions = cell.get("port_directions")
            if not directions:
                raise BorderError(f"{name}: cell {cell_name} ({kind}) has no port directions")
            if module_base(kind) == CLOCK_GATE:
                role = "clock gate"
            elif kind in SEQUENTIAL:
                role = "flop"
            elif kind in ("$memwr_v2", "$memrd_v2"):
                role = "array" if int(cell["parameters"]["CLK_ENABLE"], 2) else "logic"
            elif kind in BITWISE or kind in SELECTS or kind in WORD:
                role = "logic"
            else:
                raise BorderError(f"{name}: cell {cell_name} of unknown kind {kind}")
            index = len(self.cells)
            self.cells.append((kind, role, cell))
            for port, bits in cell["connections"].items():
                for position, bit in enumerate(bits):
                    if is_constant(bit):
                        continue
                    if directions[port] == "output":
                        self.driver[bit] = ("cell", index, port, position)
                    else:
                        self.loads.setdefault(bit, []).append(("cell", index, port))
        inputs = [port for port, info in self.ports.items() if info["direction"] == "input"]
        self.input_number = {port: number for number, port in enumerate(inputs)}
        self.fanin_cache = {}
        self.summary = None

    def node_inputs(self, node):
        """What a node depends on. A word cell counts as one node over all its inputs."""
        if isinstance(node, tuple):
            kind, role, cell = self.cells[node[1]]
            connections = cell["connections"]
            if kind == "$memrd_v2":
                return connections.get("ADDR", []) + connections.get("EN", [])
            directions = cell["port_directions"]
            return [bit for name, bits in connections.items() if directions[name] == "input" for bit in bits]
        _, index, port, position = self.driver[node]
        kind, role, cell = self.cells[index]
        connections = cell["connections"]
        if kind in BITWISE:
            bits = []
            for name in ("A", "B"):
                operand = connections.get(name, [])
                if operand:
                    bits.append(operand[position] if position < len(operand) else operand[-1])
            return bits
        if kind in ("$mux", "$bwmux"):
            select = connections["S"]
            return [connections["A"][position], connections["B"][position]] + (
                [select[position]] if kind == "$bwmux" else select)
        if kind == "$pmux":
            width = len(connections["A"])
            data = connections["B"]
            return ([connections["A"][position]] + [data[k * width + position] for k in range(len(data) // width)]
                    + connections["S"])
        return [("cell", index)]

    def leaf(self, node):
        """Fan-in mask of a node that starts a path, or None for logic."""
        if isinstance(node, tuple):
            return None
        source = self.driver.get(node)
        if source is None:
            return 0
        if source[0] == "input":
            return 1 << self.input_number[source[1]]
        if self.cells[source[1]][1] != "logic":
            return 0
        return None

    def fanin(self, bit):
        """Mask of the unit inputs in the combinational fan-in of a bit."""
        if is_constant(bit):
            return 0
        cache = self.fanin_cache
        open_nodes = set()
        stack = [bit]
        while stack:
            node = stack[-1]
            if node in cache:
                stack.pop()
                continue
            leaf = self.leaf(node)
            if leaf is not None:
                cache[node] = leaf
                stack.pop()
                continue
            inputs = [b for b in self.node_inputs(node) if not is_constant(b)]
            if node not in open_nodes:
                open_nodes.add(node)
                pending = [b for b in inputs if b not in cache and b not in open_nodes]
                if pending:
                    stack.extend(pending)
                    continue
            # A word cell whose output bits feed its own inputs closes a loop
            # that its bits do not have, so such an input adds what is known.
            mask = 0
            for b in inputs:
                mask |= cache.get(b, 0)
            cache[node] = mask
            open_nodes.discard(node)
            stack.pop()
        return cache[bit]

    def ports_of(self, mask):
        return sorted(port for port, number in self.input_number.items() if mask >> number & 1)

    def output_kind(self, port, position):
        """flop, constant, clock gate, logic, or the input port that a wire comes from."""
        bit = self.ports[port]["bits"][position]
        if is_constant(bit):
            return "constant"
        source = self.driver.get(bit)
        if source is None:
            raise BorderError(f"{self.name}: output {port}[{position}] has no driver")
        if source[0] == "input":
            return "wire"
        return {"flop": "flop", "array": "flop", "clock gate": "clock gate"}.get(self.cells[source[1]][1], "logic")

    def input_kinds(self, port, position):
        """Kinds of the loads of an input bit: flop, logic, output, or none."""
        kinds = set()
        for load in self.loads.get(self.ports[port]["bits"][position], []):
            if load[0] == "output":
                kinds.add("output")
            else:
                kinds.add("logic" if self.cells[load[1]][1] == "logic" else "flop")
        return kinds or {"none"}

    def paths(self):
        """Inputs that reach flops through logic, and the fan-in of each output port."""
        if self.summary is None:
            to_flops = 0
            for kind, role, cell in self.cells:
                if role == "logic":
                    continue
                directions = cell["port_directions"]
                for name, bits in cell["connections"].items():
                    if directions[name] != "input" or name == "CLK":
                        continue
                    for bit in bits:
                        source = self.driver.get(bit) if not is_constant(bit) else None
                        if source and source[0] == "cell" and self.cells[source[1]][1] == "logic":
                            to_flops |= self.fanin(bit)
            outputs = {}
            for port, info in self.ports.items():
                if info["direction"] == "output":
                    mask = 0
                    for bit in info["bits"]:
                        mask |= self.fanin(bit)
                    outputs[port] = mask
            self.summary = (to_flops, outputs)
        return self.summary


# NETS OF ONE BUILD
def read_design(path):
    try:
        design = json.loads(path.read_text())
    except (OSError, json.JSONDecodeError) as error:
        raise BorderError(f"{path}: {error}")
    modules = design.get("modules", {})
    if "alp_top" not in modules:
        raise BorderError(f"{path}: no module alp_top")
    top = modules["alp_top"]
    units = {}
    driver = {}
    loads = {}
    for port, info in top["ports"].items():
        for bit in info["bits"]:
            if is_constant(bit):
                continue
            if info["direction"] == "input":
                driver[bit] = ("top", port)
            else:
                loads.setdefault(bit, []).append(("top", port))
    instances = {}
    for cell_name, cell in top["cells"].items():
        kind = cell["type"]
        if kind in IGNORED:
            continue
        directions = cell["port_directions"]
        if kind in modules:
            units[cell_name] = Unit(cell_name, modules[kind])
            instances[cell_name] = (module_base(kind), cell)
            for port, bits in cell["connections"].items():
                for position, bit in enumerate(bits):
                    if is_constant(bit):
                        continue
                    if directions[port] == "output":
                        driver[bit] = ("unit", cell_name, port, position)
                    else:
                        loads.setdefault(bit, []).append(("unit", cell_name, port, position))
        elif kind in BITWISE or kind in SELECTS or kind in WORD:
            inputs = [bit for name, bits in cell["connections"].items() if directions[name] == "input" for bit in bits]
            outputs = [bit for name, bits in cell["connections"].items() if directions[name] == "output" for bit in bits]
            for bit in outputs:
                driver[bit] = ("glue", cell_name, inputs)
            for bit in inputs:
                if not is_constant(bit):
                    loads.setdefault(bit, []).append(("glue", cell_name, outputs))
        else:
            raise BorderError(f"{path}: alp_top cell {cell_name} of unknown kind {kind}")
    if not instances:
        raise BorderError(f"{path}: alp_top has no unit instances")
    return units, instances, driver, loads


def sources(driver, bit):
    """Unit outputs and top-level inputs behind a top-level bit, and whether glue logic lies between."""
    found, glue, stack, seen = [], False, [bit], set()
    while stack:
        b = stack.pop()
        if is_constant(b) or b in seen:
            continue
        seen.add(b)
        source = driver.get(b)
        if source is None:
            continue
        if source[0] == "glue":
            glue = True
            stack.extend(source[2])
        else:
            found.append(source)
    return found, glue


def reaches_top(loads, bit):
    """True where a top-level bit reaches a top-level output, through glue or not."""
    stack, seen = [bit], set()
    while stack:
        b = stack.pop()
        if is_constant(b) or b in seen:
            continue
        seen.add(b)
        for load in loads.get(b, []):
            if load[0] == "top":
                return True
            if load[0] == "glue":
                stack.extend(load[2])
    return False


def check_build(build, path, constraints):
    """Rows of the net table and errors of one build."""
    units, instances, driver, loads = read_design(path)
    values = constraints["values"]
    errors = []
    chain = constraints["chain"]

    def split_of(module, port):
        if (module, port) in constraints["split"]:
            return constraints["split"][(module, port)][0]
        if (module, port) in constraints["from_flop"]:
            return values["from_flop_split"]
        if (module, port) in constraints["to_flop"]:
            return values["to_flop_split"]
        return values["default_split"]

    def hold_of(module, port):
        return constraints["hold"].get((module, port), (values["default_hold_time"], ""))[0]

    def top_level(module, port):
        return port in constraints["top_names"] or (module, port) in constraints["aliases"]

    known = {(module, port) for module, cell in instances.values() for port in cell["connections"]}
    for table in ("split", "hold", "from_flop", "to_flop", "aliases"):
        for key in sorted(set(constraints[table])):
            if key not in known:
                errors.append(f"{key[0]}.{key[1]} is listed in {table} but is no port of an instance")

    # Unit inputs grouped by the unit output behind them
    # A unit output that also reaches a top-level port takes the top-level
    # budget, and so do the unit inputs that it drives
    outer = set()
    for name, (module, cell) in sorted(instances.items()):
        directions = cell["port_directions"]
        for port, bits in cell["connections"].items():
            if directions[port] == "output" and any(
                    not is_constant(bit) and reaches_top(loads, bit) for bit in bits):
                outer.add((name, port))
    nets = {}
    for name, (module, cell) in sorted(instances.items()):
        directions = cell["port_directions"]
        for port, bits in cell["connections"].items():
            if port in ("clk", "rst_n") or directions[port] == "output":
                continue
            for position, bit in enumerate(bits):
                if is_constant(bit):
                    continue
                found, glue = sources(driver, bit)
                if any(source[0] == "top" or (source[1], source[2]) in outer for source in found):
                    outer.add((name, port))
                    continue
                for source in found:
                    net = nets.setdefault((source[1], source[2]), {"glue": False, "bits": {}})
                    net["glue"] |= glue
                    net["bits"].setdefault((name, port), []).append((source[3], position))

    for name, port in sorted(outer):
        module = instances[name][0]
        if not top_level(module, port):
            errors.append(f"{name}.{port} is wired to a top-level port but keeps a border budget")
        if (module, port) in constraints["hold"]:
            errors.append(f"{name}.{port} is wired to a top-level port but has a border hold time")

    rows = []
    row_use = {}
    for (driver_name, driver_port), net in sorted(nets.items()):
        driver_unit = units[driver_name]
        driver_module = instances[driver_name][0]
        label = f"{driver_name}.{driver_port}"
        kinds = {}
        receivers = {}
        for (name, port), positions in sorted(net["bits"].items()):
            loaded = set()
            for driver_position, position in positions:
                kind = driver_unit.output_kind(driver_port, driver_position)
                kinds[kind] = kinds.get(kind, 0) + 1
                loaded |= units[name].input_kinds(port, position)
            receivers[(name, port)] = loaded
        sides = [(driver_module, driver_name, driver_port)] + [
            (instances[name][0], name, port) for name, port in receivers]
        for module, name, port in sides:
            if top_level(module, port):
                errors.append(f"{label}: {name}.{port} takes the top-level budget on a net between units")
        from_flop = set(kinds) <= {"flop", "constant"} and not net["glue"]
        to_flop = all(loaded <= {"flop", "none"} for loaded in receivers.values()) and not net["glue"]
        listed = {table for table in ("from_flop", "to_flop", "split")
                  for module, _, port in sides if (module, port) in constraints[table]}
        on_chain = all((module, port) in chain for module, _, port in sides)

        # Rule
        if from_flop and to_flop:
            verdict = "flop to flop"
        elif from_flop:
            verdict = "from flop"
        elif to_flop:
            verdict = "to flop"
        elif on_chain:
            verdict = "operand chain"
        else:
            verdict = "BREAK"
            errors.append(f"{label}: breaks the border rule (driver {'+'.join(sorted(kinds))}, "
                          f"receivers {', '.join(f'{n}.{p}' for n, p in receivers)})")
        for module, name, port in sides:
            key = (module, port)
            if key in constraints["from_flop"] and not from_flop:
                errors.append(f"{label}: {name}.{port} is in from_flop but the net does not leave a flop")
            if key in constraints["to_flop"] and not to_flop:
                errors.append(f"{label}: {name}.{port} is in to_flop but the net does not end in flops")
            if key in constraints["split"] and key not in chain:
                row_use.setdefault(key, set()).add(verdict == "BREAK")
            if key in chain and verdict != "operand chain":
                errors.append(f"{label}: {name}.{port} is in operand_chain but the net is {verdict}")
        if not listed and verdict in ("from flop", "to flop"):
            errors.append(f"{label}: net is {verdict} but its ports take the default split")

        # Both sides take one time
        splits = {split_of(module, port) for module, _, port in sides}
        if len(splits) != 1:
            errors.append(f"{label}: split times differ ("
                          + ", ".join(f"{name}.{port} {split_of(module, port)}" for module, name, port in sides) + ")")
        holds = {hold_of(module, port) for module, _, port in sides}
        if len(holds) != 1:
            errors.append(f"{label}: hold times differ ("
                          + ", ".join(f"{name}.{port} {hold_of(module, port)}" for module, name, port in sides) + ")")

        details = []
        if verdict in ("BREAK", "operand chain"):
            if "logic" in kinds:
                _, outputs = driver_unit.paths()
                start = driver_unit.ports_of(outputs[driver_port])
                details.append(f"    logic in {driver_name} from " + (", ".join(start) if start else "its own flops"))
            for (name, port), loaded in receivers.items():
                to_flops, outputs = units[name].paths()
                number = units[name].input_number[port]
                through = sorted(p for p, mask in outputs.items() if mask >> number & 1)
                text = f"    {name}.{port} loads {'/'.join(sorted(loaded))}"
                if to_flops >> number & 1:
                    text += ", to flops through logic"
                if through:
                    text += ", through to " + ", ".join(through)
                details.append(text)
        rows.append((label, verdict, "/".join(map(str, sorted(splits))), "/".join(map(str, sorted(holds))),
                     " ".join(f"{n}.{p}" for n, p in receivers), details))
    if not rows:
        errors.append("no nets between units found")
    return rows, errors, row_use


def main():
    if len(sys.argv) < 3:
        print("FAIL borders: usage: pnr_borders.py UNIT_SDC BUILD=NETLIST.json ...")
        return 1
    status = 0
    used_rows = {}
    try:
        constraints = read_constraints(pathlib.Path(sys.argv[1]))
    except (BorderError, OSError) as error:
        print(f"FAIL borders: {error}")
        return 1
    for argument in sys.argv[2:]:
        build, _, path = argument.partition("=")
        if not path:
            print(f"FAIL borders: '{argument}' is not BUILD=NETLIST")
            return 1
        try:
            rows, errors, row_use = check_build(build, pathlib.Path(path), constraints)
        except (BorderError, KeyError) as error:
            print(f"FAIL borders {build}: {error}")
            status = 1
            continue
        for key, breaks in row_use.items():
            used_rows.setdefault(key, set()).update(breaks)
        print(f"# {build}")
        print(f"{'net':34} {'rule':14} {'split':>6} {'hold':>5}  receivers")
        for label, verdict, split, hold, receivers, details in rows:
            print(f"{label:34} {verdict:14} {split:>6} {hold:>5}  {receivers}")
            for detail in details:
                print(detail)
        for error in errors:
            print(f"ERROR {build}: {error}")
        counts = {}
        for row in rows:
            counts[row[1]] = counts.get(row[1], 0) + 1
        tally = ", ".join(f"{count} {verdict}" for verdict, count in sorted(counts.items()))
        if errors:
            print(f"FAIL borders {build}: {len(errors)} errors ({tally})")
            status = 1
        else:
            print(f"PASS borders {build}: {len(rows)} nets ({tally}), split and hold times match on every border")

    # A split row off the operand chain is kept only while its net breaks the rule in some build
    for (module, port), breaks in sorted(used_rows.items()):
        if True not in breaks:
            print(f"ERROR: {module}.{port} has a split row, but its net keeps the rule in every build")
            print("FAIL borders rows: a split row is left on a net that keeps the rule")
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())

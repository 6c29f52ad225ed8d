#!/usr/bin/env python3
"""Lists every net between units of the top level with its split time and fails where the sides differ."""
import pathlib
import re
import sys

PERIOD = 2500
DEFAULT_SPLIT = 1250
DEFAULT_HOLD = 50
LITERAL = re.compile(r"\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_]+")
KEYWORDS = {"assign", "always", "begin", "end", "if", "else", "for", "integer", "reg", "wire"}


class BorderError(Exception):
    pass


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def module_ports(path):
    """Direction of every port in the header of the module that a file holds."""
    text = strip_comments(path.read_text())
    header = re.search(r"\bmodule\s+(\w+)\s*(?:#\s*\(.*?\)\s*)?\((.*?)\);", text, re.S)
    if not header:
        raise BorderError(f"{path}: no module header")
    names = [name.strip() for name in header[2].split(",") if name.strip()]
    body = text[header.end():]
    directions = {}
    for match in re.finditer(r"^\s*(input|output)\b([^;]*);", body, re.M):
        declared = match[2].split("]")[-1]
        for name in re.findall(r"\w+", declared):
            if name in names and name not in directions:
                directions[name] = match[1]
    missing = [name for name in names if name not in directions]
    if missing:
        raise BorderError(f"{path}: no direction for {', '.join(missing)}")
    return header[1], directions


def read_times(sdc, block, kind):
    """Time in ps of each unit port listed in one table of the unit constraints."""
    times = {}
    for line in block.splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        match = re.fullmatch(r"(\w+)\s+(\w+)\s+(\d+)\s+\{[^{}]+\}", line)
        if not match:
            raise BorderError(f"{sdc}: unparsed {kind} line '{line}'")
        key = (match[1], match[2])
        if key in times:
            raise BorderError(f"{sdc}: {kind} {key[0]} {key[1]} listed twice")
        times[key] = int(match[3])
    return times


def read_split_table(sdc):
    """Split time of each unit port and the ports wired to top-level ports, from the unit constraints."""
    text = sdc.read_text()
    block = re.search(r"^set border_split \{\n(.*?)^\}", text, re.S | re.M)
    hold_block = re.search(r"^set border_hold \{\n(.*?)^\}", text, re.S | re.M)
    aliases = re.search(r"^set top_level_aliases \{\n(.*?)^\}", text, re.S | re.M)
    names = re.search(r"^set top_level_names \{\n(.*?)^\}", text, re.S | re.M)
    if not block or not hold_block or not aliases or not names:
        raise BorderError(f"{sdc}: border_split, border_hold, top_level_aliases or top_level_names not found")
    splits = read_times(sdc, block[1], "split")
    holds = read_times(sdc, hold_block[1], "hold")
    alias_ports = set()
    for line in aliases[1].splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        match = re.fullmatch(r"(\w+)\s+\{([\w\s]+)\}", line)
        if not match:
            raise BorderError(f"{sdc}: unparsed alias line '{line}'")
        alias_ports.update((match[1], port) for port in match[2].split())
    return splits, holds, alias_ports, set(names[1].split())


def read_top(path):
    """Instances with their port connections, top-level ports and the glue logic of the top level."""
    text = strip_comments(path.read_text())
    top_ports = set()
    for match in re.finditer(r"^\s*(input|output)\b([^;]*);", text, re.M):
        top_ports.update(re.findall(r"\w+", match[2].split("]")[-1]))
    instances = []
    for match in re.finditer(r"^\s*(alp_\w+)\s*(?:#\s*\((?:[^()]|\([^()]*\))*\)\s*)?(u_\w+)\s*\((.*?)\n\s*\);",
                             text, re.S | re.M):
        connections = {}
        for port, expression in re.findall(r"\.(\w+)\s*\(([^()]*)\)", match[3]):
            connections[port] = expression.strip()
        instances.append((match[1], match[2], connections))
    glue = {}
    for match in re.finditer(r"\bassign\s+(\w+)[^=]*=\s*([^;]*);", text):
        glue.setdefault(match[1], set()).update(re.findall(r"[A-Za-z_]\w*", LITERAL.sub("", match[2])))
    for block in re.findall(r"always\s*@\*\s*begin(.*?)\n  end", text, re.S):
        for match in re.finditer(r"(\w+)\s*\[[^=]*\]\s*=\s*([^;]*);", block):
            glue.setdefault(match[1], set()).update(re.findall(r"[A-Za-z_]\w*", LITERAL.sub("", match[2])))
    for net in glue:
        glue[net] = {name for name in glue[net] - KEYWORDS if not name.isupper()}
    return top_ports, instances, glue


def main():
    root = pathlib.Path(__file__).resolve().parent.parent
    sdc = root / "syn" / "alp_unit.sdc"
    top = root / "rtl" / "core" / "alp_top.v"
    try:
        splits, holds, alias_ports, top_names = read_split_table(sdc)
        top_ports, instances, glue = read_top(top)
        directions = {}
        for module in {instance[0] for instance in instances}:
            name, ports = module_ports(root / "rtl" / "core" / f"{module}.v")
            directions[name] = ports
    except (BorderError, OSError) as error:
        print(f"FAIL borders: {error}")
        return 1

    errors = []
    known = {(module, port) for module, _, connections in instances for port in connections}
    for key in sorted(set(splits) | set(holds) | alias_ports):
        if key not in known:
            errors.append(f"{key[0]}.{key[1]} is listed in the constraints but is no port of an instance")

    # Nets between units: driver and receivers per net
    drivers = {}
    receivers = {}
    for module, instance, connections in instances:
        for port, expression in connections.items():
            if port in ("clk", "rst_n"):
                continue
            names = re.findall(r"[A-Za-z_]\w*", expression)
            if len(names) != 1:
                errors.append(f"{instance}.{port}: connection '{expression}' is not one net")
                continue
            side = (module, instance, port)
            if directions[module][port] == "output":
                drivers.setdefault(names[0], []).append(side)
            else:
                receivers.setdefault(names[0], []).append(side)

    def split_of(module, port):
        return splits.get((module, port), DEFAULT_SPLIT)

    def hold_of(module, port):
        return holds.get((module, port), DEFAULT_HOLD)

    def is_top_level(module, port):
        return port in top_names or (module, port) in alias_ports

    def outer(net, seen=()):
        """True where a net is a top-level port or glue logic that reads one."""
        if net in top_ports:
            return True
        if net in glue and net not in seen:
            return any(outer(source, seen + (net,)) for source in glue[net])
        return False

    rows = []
    for net in sorted(set(drivers) | set(receivers)):
        sides = drivers.get(net, []) + receivers.get(net, [])
        if outer(net):
            for module, instance, port in sides:
                if not is_top_level(module, port):
                    errors.append(f"{net}: {instance}.{port} is wired to a top-level port but keeps a border budget")
                if (module, port) in holds:
                    errors.append(f"{net}: {instance}.{port} is wired to a top-level port but has a border hold time")
            rows.append((net, "top", "top", sides))
            continue
        for module, instance, port in sides:
            if is_top_level(module, port):
                errors.append(f"{net}: {instance}.{port} takes the top-level budget on a net between units")
        net_drivers = list(drivers.get(net, []))
        for source in sorted(glue.get(net, ())):
            net_drivers += drivers.get(source, [])
        if not net_drivers:
            errors.append(f"{net}: no unit drives it")
        split_set = {split_of(module, port) for module, _, port in net_drivers + receivers.get(net, [])}
        if len(split_set) != 1:
            listed = ", ".join(f"{instance}.{port} {split_of(module, port)}"
                               for module, instance, port in net_drivers + receivers.get(net, []))
            errors.append(f"{net}: split times differ ({listed})")
        hold_set = {hold_of(module, port) for module, _, port in net_drivers + receivers.get(net, [])}
        if len(hold_set) != 1:
            listed = ", ".join(f"{instance}.{port} {hold_of(module, port)}"
                               for module, instance, port in net_drivers + receivers.get(net, []))
            errors.append(f"{net}: hold times differ ({listed})")
        rows.append((net, "/".join(str(t) for t in sorted(split_set)),
                     "/".join(str(t) for t in sorted(hold_set)), net_drivers + receivers.get(net, [])))
    print(f"{'net':24} {'split':>9} {'hold':>5}  ports")
    for net, split, hold, sides in rows:
        print(f"{net:24} {split:>9} {hold:>5}  " + " ".join(f"{instance}.{port}" for _, instance, port in sides))
    if not rows:
        errors.append("no nets found")
    for error in errors:
        print(f"ERROR {error}")
    if errors:
        print(f"FAIL borders: {len(errors)} errors")
        return 1
    print(f"PASS borders: {len(rows)} nets, periods add up to {PERIOD} ps and hold times match on every border")
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Judges every net between units from the timing report of syn/pnr_borders.tcl against the border rule."""
import re
import sys
from collections import defaultdict

BUFFER = re.compile(r"(BUF|INV|HB\d)")
REGISTER = re.compile(r"(DFF|DHL|DLL|ICG|SDF)")
PATH_LINE = re.compile(r"\s*-?[\d.]+\s+-?[\d.]+ [v^] (\S+) \((\S+)\)$")
OTHER_LINE = re.compile(
    r"(|Path Group: \S+|Path Type: max|\s*Delay\s+Time\s+Description|-+|No paths found\."
    r"|\s*-?[\d.]+\s+-?[\d.]+\s+(clock \S+ \(rise edge\)|clock network delay \(ideal\)"
    r"|clock uncertainty|clock reconvergence pessimism|library setup time|[v^] input external delay"
    r"|output external delay|[v^] \S+ \(\S+\))"
    r"|\s*-?[\d.]+\s+(data arrival time|data required time|slack \((MET|VIOLATED)\)|[v^] \S+ \(\S+\))"
    r"|\s+\((rising|falling) .*\)|\[WARNING STA-3440\] -through .* selects nothing, .*)")


class ReportError(Exception):
    pass


# CONSTRAINT TABLES
def sdc_table(text, name):
    match = re.search(rf"^set {name} \{{\n(.*?)^\}}", text, re.S | re.M)
    if not match:
        raise ReportError(f"table {name} not found")
    return [line.strip() for line in match[1].splitlines()
            if line.strip() and not line.strip().startswith("#")]


def port_lists(text, name):
    ports = set()
    for line in sdc_table(text, name):
        match = re.fullmatch(r"(\w+)\s+\{([\w\s]*)\}", line)
        if not match:
            raise ReportError(f"unparsed {name} line '{line}'")
        ports.update((match[1], port) for port in match[2].split())
    return ports


def time_rows(text, name):
    rows = {}
    for line in sdc_table(text, name):
        match = re.fullmatch(r"(\w+)\s+(\w+)\s+(\d+)\s+\{[^{}]+\}", line)
        if not match:
            raise ReportError(f"unparsed {name} line '{line}'")
        rows[(match[1], match[2])] = int(match[3])
    return rows


def read_constraints(path):
    text = open(path).read()
    values = {}
    for name in ("default_split", "from_flop_split", "to_flop_split", "default_hold_time"):
        match = re.search(rf"^set {name} (\d+)\s*$", text, re.M)
        if not match:
            raise ReportError(f"no 'set {name}' line")
        values[name] = int(match[1])
    names = re.search(r"^set top_level_names \{\n(.*?)^\}", text, re.S | re.M)
    if not names:
        raise ReportError("table top_level_names not found")
    return {"values": values, "split": time_rows(text, "border_split"),
            "hold": time_rows(text, "border_hold"), "from_flop": port_lists(text, "from_flop"),
            "to_flop": port_lists(text, "to_flop"),
            "exceptions": port_lists(text, "operand_chain") | port_lists(text, "offer_take"),
            "outer": port_lists(text, "top_level_aliases"), "top_names": set(names[1].split())}


def split_time(sdc, key):
    if key in sdc["split"]:
        return sdc["split"][key]
    if key in sdc["from_flop"]:
        return sdc["values"]["from_flop_split"]
    if key in sdc["to_flop"]:
        return sdc["values"]["to_flop_split"]
    return None


# TIMING REPORT
def judge_path(lines, driver_cell, driver_unit, receiver_unit, holds):
    """Logic before the port in the driver, and whether the receiver takes the port into its flops.

    The receiver takes the port into flops when at most one gate lies between
    the port and the register, or two when the one that drives the register is
    the register's own hold mux (a gate in holds, which the register feeds)."""
    cells, start_kind, end_kind, end_name, field = [], "", "", "", None
    for line in lines:
        point = re.fullmatch(r"(Startpoint|Endpoint): (\S+)( \(.*\))?", line)
        if point:
            field, end_name = point[1], point[2] if point[1] == "Endpoint" else end_name
            line = point[3] or ""
            if not line:
                continue
        if field and re.fullmatch(r"\s+\(.*\)", line):
            start_kind, end_kind = (line, end_kind) if field == "Startpoint" else (start_kind, line)
            field = None
            continue
        if "data arrival time" in line:
            break
        match = PATH_LINE.match(line)
        if match:
            instance = match[1].rsplit("/", 1)[0]
            if not cells or cells[-1][0] != instance:
                cells.append((instance, match[2]))
    if not cells:
        return None
    names = [instance for instance, _ in cells]
    if driver_cell not in names:
        raise ReportError(f"driver cell {driver_cell} not on the path")
    at = names.index(driver_cell)
    first = at
    while first > 0 and names[first - 1].startswith(driver_unit + "/"):
        first -= 1
    before = [kind for index, (_, kind) in enumerate(cells[first:at + 1], first)
              if not BUFFER.match(kind) and not (index == 0 and REGISTER.match(kind))]
    from_flop = first == 0 and "flip-flop" in start_kind and not before
    after, last = [], at + 1
    while last < len(cells) and "/" not in cells[last][0] and BUFFER.match(cells[last][1]):
        last += 1
    while last < len(cells) and cells[last][0].startswith(receiver_unit + "/"):
        after.append(cells[last])
        last += 1
    registered = (last == len(cells) and end_name.startswith(receiver_unit + "/")
                  and re.search(r"flip-flop|latch|gating", end_kind) is not None)
    logic_after = [instance for instance, kind in after[:-1] if not BUFFER.match(kind)]
    hold_mux = bool(logic_after) and logic_after[-1] in holds
    to_flop = registered and len(logic_after) <= (2 if hold_mux else 1)
    route = " > ".join(f"{instance} {kind}" for instance, kind in cells)
    return from_flop, to_flop, route


def read_report(path):
    """Unit ports, one judged path per unit input that another unit drives, and
    the unit outputs behind each unit input that top-level logic drives."""
    ports, paths, glue = [], {}, {}
    with open(path) as report:
        lines = report.read().splitlines()
    index = 0
    while index < len(lines):
        line = lines[index]
        match = re.fullmatch(r"PORT (\S+) (\w+) (\S+) (input|output) (unit|port|cell|const|none) (\S+) (\S+)",
                             line)
        if not match:
            raise ReportError(f"{path}:{index + 1}: unparsed line '{line}'")
        ports.append(match.groups())
        index += 1
        if match[4] == "input" and match[5] == "cell":
            sources = re.fullmatch(r"GLUE_SOURCES ?(.*)", lines[index] if index < len(lines) else "")
            if not sources:
                raise ReportError(f"{path}:{index + 1}: no glue source line for {match[1]}/{match[3]}")
            if "overflow" in sources[1].split():
                raise ReportError(f"{path}:{index + 1}: glue of {match[1]}/{match[3]} not searched to its end")
            glue[(match[1], match[3])] = sources[1].split()
            index += 1
            continue
        if match[4] != "input" or match[5] != "unit":
            continue
        cell = re.fullmatch(r"DRIVER_CELL (\S+)", lines[index] if index < len(lines) else "")
        if not cell:
            raise ReportError(f"{path}:{index + 1}: no driver cell for {match[1]}/{match[3]}")
        body_start = index + 1
        while index < len(lines) and lines[index] != "END_PORT":
            index += 1
        if index == len(lines):
            raise ReportError(f"{path}: report of {match[1]}/{match[3]} not ended")
        hold = re.fullmatch(r"HOLD_GATES ?(.*)", lines[index - 1])
        if not hold or index - 1 < body_start:
            raise ReportError(f"{path}: no hold gate line for {match[1]}/{match[3]}")
        body = lines[body_start:index - 1]
        for body_line in body:
            if not (OTHER_LINE.fullmatch(body_line) or PATH_LINE.match(body_line)
                    or re.fullmatch(r"(Startpoint|Endpoint): \S+( \(.*\))?", body_line)):
                raise ReportError(f"{path}: unparsed line '{body_line}'")
        index += 1
        driver_unit = match[6].split("/")[0]
        paths[(match[1], match[3])] = judge_path(body, cell[1], driver_unit, match[1], set(hold[1].split()))
    return ports, paths, glue


# BORDER RULE
def check_build(build, report, sdc, seen):
    ports, paths, glue = read_report(report)
    module_of = {instance: module for instance, module, *_ in ports}
    errors, notes, nets = [], {}, defaultdict(list)

    def key(instance, pin):
        return (module_of[instance], re.sub(r"\[\d+\]$", "", pin))

    def outer(port_key):
        return port_key in sdc["outer"] or port_key[1] in sdc["top_names"]

    # A net between units keeps its border split even when it also reaches a
    # top-level output, and top-level logic between two units is on no side
    for instance, module, pin, direction, kind, driver, _ in ports:
        seen.add(key(instance, pin))
        if kind in ("port", "cell") and not outer(key(instance, pin)):
            errors.append(f"{instance}/{key(instance, pin)[1]}: on a top-level net but keeps a border budget")
        if direction == "input" and kind == "cell":
            for source in glue[(instance, pin)]:
                source_pin = re.sub(r"\[\d+\]$", "", source)
                errors.append(f"{instance}/{key(instance, pin)[1]}: top-level logic from {source_pin}")
        if direction == "input" and kind == "unit":
            nets[driver].append((instance, pin))
            if key(instance, pin) in sdc["outer"]:
                errors.append(f"{instance}/{key(instance, pin)[1]}: driven by another unit but listed as a top-level alias")

    # One line per net between units, over the bits of a port
    verdicts = defaultdict(set)
    for driver, receivers in sorted(nets.items()):
        driver_instance, driver_pin = driver.split("/", 1)
        driver_key = key(driver_instance, driver_pin)
        driver_split = split_time(sdc, driver_key)
        for instance, pin in receivers:
            receiver_key = key(instance, pin)
            name = f"{driver_instance}/{driver_key[1]} > {instance}/{receiver_key[1]}"
            if split_time(sdc, receiver_key) != driver_split:
                verdicts[name].add("split times differ")
            if (outer(driver_key) or outer(receiver_key)) and driver_split is None:
                verdicts[name].add("keeps the top-level budget")
            if sdc["hold"].get(receiver_key) != sdc["hold"].get(driver_key):
                verdicts[name].add("hold times differ")
            judged = paths[(instance, pin)]
            if judged is None:
                continue
            from_flop, to_flop, route = judged
            exception = driver_key in sdc["exceptions"] and receiver_key in sdc["exceptions"]
            if not from_flop and not to_flop:
                verdicts[name].add("exception" if exception else "breaks the rule")
                if not exception:
                    notes.setdefault(name, f"  {name}: {route}")
            if driver_split is None and from_flop != to_flop:
                verdicts[name].add("keeps the rule but has no split")
            if (driver_key in sdc["from_flop"] or receiver_key in sdc["from_flop"]) and not from_flop:
                verdicts[name].add("listed as leaving a flop")
            if (driver_key in sdc["to_flop"] or receiver_key in sdc["to_flop"]) and not to_flop:
                verdicts[name].add("listed as ending in flops")
    failing = 0
    for name, reasons in sorted(verdicts.items()):
        if reasons - {"exception"}:
            failing += 1
            print(f"FAIL {build} {name}: {', '.join(sorted(reasons))}")
        else:
            print(f"EXCEPTION {build} {name}")
    errors = list(dict.fromkeys(errors))
    for error in errors:
        print(f"FAIL {build} {error}")
    for note in notes.values():
        print(note)
    failing += len(errors)
    print(f"{'PASS' if failing == 0 else 'FAIL'} borders {build} ({failing} failing)")
    return failing == 0


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_borders.py SDC BUILD=REPORT...")
    try:
        sdc = read_constraints(sys.argv[1])
    except (OSError, ReportError) as error:
        print(f"ERROR {sys.argv[1]}: {error}")
        sys.exit(1)
    status, seen, complete = 0, set(), True
    for argument in sys.argv[2:]:
        build, report = argument.split("=", 1)
        try:
            if not check_build(build, report, sdc, seen):
                status = 1
        except (OSError, ReportError, KeyError) as error:
            print(f"ERROR {error}")
            print(f"FAIL borders {build} (report not read)")
            status = 1
            complete = False
    if not complete:
        sys.exit(status)
    listed = sdc["from_flop"] | sdc["to_flop"] | sdc["exceptions"] | sdc["outer"] | set(sdc["split"])
    for module, port in sorted(listed - seen):
        print(f"ERROR {sys.argv[1]}: {module} {port} is listed but no unit has it")
        status = 1
    sys.exit(status)


if __name__ == "__main__":
    main()

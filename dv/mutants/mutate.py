#!/usr/bin/env python3
import os
import re
import sys

USAGE = """usage:
  mutate.py candidates FILE...               eligible lines as file, line, class, text
  mutate.py rows SEED FIRST_ID < DRAWN       table rows for drawn candidate lines
  mutate.py apply TREE FILE LINE OLD NEW     edit one line of a copied tree
  mutate.py holds TREE FILE OLD              whether a line still holds OLD
"""

# FAULT OPERATORS
# Fixed order; a line's fault is one of the operators that match it.
OPERATORS = [
    ("eq_to_ne", re.compile(r"=="), "!="),
    ("ne_to_eq", re.compile(r"!="), "=="),
    ("and_to_or", re.compile(r"&&"), "||"),
    ("or_to_and", re.compile(r"\|\|"), "&&"),
    ("bitand_to_bitor", re.compile(r"(?<=[\w)\]}]) & (?=[\w(~!{])"), " | "),
    ("bitor_to_bitand", re.compile(r"(?<=[\w)\]}]) \| (?=[\w(~!{])"), " & "),
    ("plus_to_minus", re.compile(r"(?<=[\w)\]}]) \+ (?=[\w(~!{])"), " - "),
    ("minus_to_plus", re.compile(r"(?<=[\w)\]}]) - (?=[\w(~!{])"), " + "),
    ("lt_to_le", re.compile(r"(?<=[\w)\]}]) < (?=[\w(~!{])"), " <= "),
    ("ge_to_gt", re.compile(r"(?<=[\w)\]}]) >= (?=[\w(~!{])"), " > "),
    ("drop_bitnot", re.compile(r"~(?=[\w({])"), ""),
    ("drop_lognot", re.compile(r"!(?=[\w({])"), ""),
    ("const_plus_one", None, None),
    ("bit_index", None, None),
    ("cond_invert", None, None),
    ("reset_value", None, None),
]

SIZED_RE = re.compile(r"\b(\d+)'([bdh])([0-9a-fA-F_]+)\b")
INDEX_RE = re.compile(r"(?<=[\w\]])\[(\d+)\]")
IF_RE = re.compile(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*begin)?\s*$")
RESET_ZERO_RE = re.compile(r"(\{\s*\w+\s*\{1'b)0(\}\s*\})|\b(\d+'[bdh])0\b")

CONTROL_RE = re.compile(
    r"valid|ready|state|sel|count|cnt|busy|_en$|_en_|enable|req|ack|grant|gnt|"
    r"hit|stall|free|take|need|avail|kill|full|empty|ptr|err|replay|reserve|"
    r"live|first|under|wake|gate|iso|credit|walk|step|pick|prio|lru|use|inc|"
    r"dec|total|eff|hold|pend|ok|win|match|flag|mask|order|rank|elim|written|"
    r"branch|open")
ASSIGN_RE = re.compile(r"([A-Za-z_]\w*)\s*(?:\[[^\]=]*\]\s*)*(?<![<>!=])<?=(?!=)")
SKIP_RE = re.compile(
    r"^\s*(reg|wire|integer|genvar|localparam|parameter|input|output|for\s*\(|"
    r"always|case\s*\(|casez\s*\(|endcase|default\s*:|function|endfunction|"
    r"begin|end\b|else\s*(begin)?\s*$)")


def code_part(text):
    return text.split("//", 1)[0].rstrip()


CONSTANT_RE = re.compile(r"^(?:[A-Z][A-Z0-9_]*|\d+)$")


def _constant_operands(text, match):
    """Both operands are parameters or numbers, as in a width expression."""
    before = re.search(r"(\w+)\s*$", text[:match.start()])
    after = re.match(r"\s*(\w+)", text[match.end():])
    return bool(before and after and CONSTANT_RE.match(before.group(1))
                and CONSTANT_RE.match(after.group(1)))


def _sized_plus_one(text):
    match = SIZED_RE.search(text)
    if not match:
        return None
    width, base, digits = int(match.group(1)), match.group(2), match.group(3)
    radix = {"b": 2, "d": 10, "h": 16}[base]
    value = (int(digits.replace("_", ""), radix) + 1) % (1 << width)
    digits = {"b": format(value, "b"), "d": str(value), "h": format(value, "x")}[base]
    return text[:match.start()] + "%d'%s%s" % (width, base, digits) + text[match.end():]


def _index_changed(text):
    match = INDEX_RE.search(text)
    if not match:
        return None
    index = int(match.group(1))
    index = index - 1 if index > 0 else 1
    return text[:match.start()] + "[%d]" % index + text[match.end():]


def _condition_inverted(text):
    match = IF_RE.match(text)
    if not match or "rst_n" in match.group(2):
        return None
    depth = 0
    for char in match.group(2):
        depth += {"(": 1, ")": -1}.get(char, 0)
        if depth < 0:
            return None
    if depth != 0:
        return None
    return "%s(!(%s))%s" % (match.group(1), match.group(2), match.group(3) or "")


def _reset_changed(text):
    match = RESET_ZERO_RE.search(text)
    if not match:
        return None
    if match.group(1):
        return text[:match.start()] + match.group(1) + "1" + match.group(2) + text[match.end():]
    return text[:match.start()] + match.group(3) + "1" + text[match.end():]


def mutations(text, in_reset):
    """Applicable (operator, new text) pairs of one line, in operator order."""
    code = code_part(text.strip())
    found = []
    for name, pattern, replacement in OPERATORS:
        new = None
        if name == "reset_value":
            new = _reset_changed(code) if in_reset else None
        elif in_reset:
            new = None
        elif pattern is not None:
            for match in pattern.finditer(code):
                if _constant_operands(code, match):
                    continue
                new = code[:match.start()] + replacement + code[match.end():]
                break
        elif name == "const_plus_one":
            new = _sized_plus_one(code)
        elif name == "bit_index":
            new = _index_changed(code)
        elif name == "cond_invert":
            new = _condition_inverted(code)
        if new is not None and new != code:
            found.append((name, new))
    return found


def candidates(path):
    """Logic lines of one file: (line, class, reset flag, text)."""
    out = []
    lines = open(path).read().split("\n")
    in_always = False
    in_function = False
    depth = 0
    reset_depth = None
    statement_open = False
    target = ""
    for number, raw in enumerate(lines, 1):
        code = code_part(raw).strip()
        if not code:
            continue
        begins = len(re.findall(r"\bbegin\b", code))
        ends = len(re.findall(r"\bend\b", code))

        # block context
        starts_always = code.startswith("always")
        starts_assign = code.startswith("assign ")
        if code.startswith("function"):
            in_function = True
        logic = in_always or in_function or starts_assign or statement_open
        in_reset = reset_depth is not None

        if starts_always:
            in_always = True
            depth = 0
        if in_always:
            if re.match(r"^(end\s+else\s+)?if\s*\(\s*!\s*rst_n\s*\)", code):
                reset_depth = depth
            elif re.match(r"^end\s+else\b", code) and reset_depth is not None \
                    and depth - 1 == reset_depth:
                reset_depth = None
                in_reset = False
            depth += begins - ends
            if reset_depth is not None and depth <= reset_depth:
                reset_depth = None
            if depth <= 0 and (ends or (not begins and code.endswith(";"))):
                in_always = False
                reset_depth = None
        if code.startswith("endfunction"):
            in_function = False

        # statement target and class
        is_if = bool(re.match(r"^(end\s+)?(else\s+)?if\s*\(", code))
        is_for = bool(re.match(r"^for\s*\(", code))
        assign = None if is_if or is_for else ASSIGN_RE.search(code)
        if assign and not statement_open:
            target = assign.group(1)
        statement_open = (starts_assign or statement_open or bool(assign)) \
            and not code.endswith(";")
        if starts_always or not logic or (SKIP_RE.match(code) and not is_if):
            continue
        if is_if and "rst_n" in code:
            continue
        if not (assign or is_if or statement_open or code.endswith(";")):
            continue
        klass = "control" if is_if or CONTROL_RE.search(target.lower()) else "data"
        if mutations(code, in_reset):
            out.append((number, klass, in_reset, code))
    return out


def unit_of(path):
    name = path.rsplit("/", 1)[-1][:-2]
    unit = name.split("_")[1]
    return "rename" if unit == "share" else unit


def main(argv):
    if len(argv) >= 3 and argv[1] == "candidates":
        for path in argv[2:]:
            for number, klass, in_reset, code in candidates(path):
                print("%s\t%d\t%s\t%d\t%s" % (path, number, klass, int(in_reset), code))
        return 0
    if len(argv) == 4 and argv[1] == "rows":
        seed = open(argv[2], "rb").read()
        row_id = int(argv[3])
        for number, line in enumerate(sys.stdin):
            path, line_no, klass, in_reset, code = line.rstrip("\n").split("\t", 4)
            found = mutations(code, in_reset == "1")
            if not found:
                raise SystemExit("no operator for %s:%s" % (path, line_no))
            operator, new = found[seed[(row_id * 7) % len(seed)] % len(found)]
            unit = unit_of(path)
            test = "dv/unit/%s/run.sh" % unit
            if unit not in os.environ.get("UNIT_TESTS", "").split():
                test = "dv/run_top.sh"
            print("\t".join(["M%02d" % row_id, path, line_no, code, new,
                             unit, klass, test, operator]))
            row_id += 1
        return 0
    if len(argv) == 7 and argv[1] == "apply":
        tree, path, line_no, old, new = argv[2:]
        full = "%s/%s" % (tree, path)
        lines = open(full).read().split("\n")
        index = int(line_no) - 1

        # a line that moved is still the same line
        matches = [i for i, text in enumerate(lines) if code_part(text.strip()) == old]
        if not matches:
            print("line gone: %s:%s" % (path, line_no))
            return 3
        if index not in matches:
            index = min(matches, key=lambda i: abs(i - index))
            print("moved to line %d" % (index + 1))
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + new
        open(full, "w").write("\n".join(lines))
        return 0
    if len(argv) == 5 and argv[1] == "holds":
        tree, path, old = argv[2:]
        lines = open("%s/%s" % (tree, path)).read().split("\n")
        if any(code_part(text.strip()) == old for text in lines):
            return 0
        print("line gone: %s" % path)
        return 3
    sys.stderr.write(USAGE)
    return 2


if __name__ == "__main__":
    sys.exit(main(sys.argv))

#!/usr/bin/env python3
import difflib
import os
import re
import subprocess
import sys

USAGE = """usage:
  mutate.py candidates FILE...               eligible lines as file, line, class, text
  mutate.py rows SEED FIRST_ID < DRAWN       table rows for drawn candidate lines
  mutate.py apply TREE FILE LINE OLD NEW     edit one line of a copied tree
                                             (LINE - takes the one line holding OLD)
  mutate.py holds TREE FILE LINE OLD         whether LINE still holds OLD
  mutate.py check TREE TABLE [ID...]         whether every row's line holds its text
  mutate.py renumber TREE TABLE [OUT]        set moved rows to their followed line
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


# TABLE ROW CHECK
def read_lines(path):
    with open(path) as handle:
        return handle.read().split("\n")


def lines_holding(lines, old):
    """Line numbers whose code is exactly OLD."""
    return [i + 1 for i, text in enumerate(lines) if code_part(text.strip()) == old]


def nearest_text(holding, number, count=3):
    """The lines holding the text nearest to NUMBER, as '229 (+3), 222 (-4)'."""
    near = sorted(holding, key=lambda n: (abs(n - number), n))[:count]
    text = ", ".join("%d (%+d)" % (n, n - number) for n in near)
    if len(holding) > count:
        text += " and %d more" % (len(holding) - count)
    return text


def read_table(path):
    rows = []
    for text in read_lines(path):
        if not text or text.startswith("#") or text.startswith("id\t"):
            continue
        fields = text.split("\t")
        if len(fields) < 5 or not fields[2].isdigit():
            raise SystemExit("unparsed row in %s: %s" % (path, text))
        rows.append(fields)
    return rows


class History:
    """Earlier versions of the table and the RTL, read from git."""

    def __init__(self, table):
        self.cache = {}
        self.table = None
        folder = os.path.dirname(os.path.abspath(table))
        top = self._git(folder, "rev-parse", "--show-toplevel")
        self.top = top.strip() if top else None
        if self.top:
            self.table = os.path.relpath(os.path.abspath(table), self.top)
            log = self._git(self.top, "log", "--format=%h", "--", self.table) or ""
            self.versions = log.split()

    @staticmethod
    def _git(folder, *args):
        try:
            return subprocess.run(["git", "-C", folder] + list(args), check=True,
                                  capture_output=True, text=True).stdout
        except (OSError, subprocess.CalledProcessError):
            return None

    def show(self, commit, path):
        key = (commit, path)
        if key not in self.cache:
            text = self._git(self.top, "show", "%s:%s" % (commit, path))
            self.cache[key] = None if text is None else text.split("\n")
        return self.cache[key]

    def anchor(self, row):
        """The commit at which the row got its present file, line and text,
        or None where no committed table has them."""
        found = None
        for commit in self.versions:
            table = self.show(commit, self.table) or []
            drawn = [t.split("\t") for t in table if t.startswith(row[0] + "\t")]
            if not drawn or drawn[0][1:4] != row[1:4]:
                break
            found = commit
        return found

    def follow(self, row, lines):
        """Where the drawn line of a row is now, by a diff of its file from
        the commit at which the row got its line: (line or None, note)."""
        if not self.top:
            return None, "not followed: the table is not in a git repository"
        commit = self.anchor(row)
        if commit is None:
            return None, "not followed: no committed table has this row as it stands"
        path, number, old = row[1], int(row[2]), row[3]
        before = self.show(commit, path)
        if before is None or number not in lines_holding(before, old):
            return None, "not followed: line %d did not hold the text at %s either" % (number, commit)
        matcher = difflib.SequenceMatcher(None, before, lines, autojunk=False)
        for start, to, size in matcher.get_matching_blocks():
            if start < number <= start + size:
                moved = to + number - start
                if moved in lines_holding(lines, old):
                    return moved, "followed from %s" % commit
        return None, "followed from %s: the drawn line was edited or removed since" % commit


def similar_lines(lines, old, count=3):
    scored = []
    for i, text in enumerate(lines):
        code = code_part(text.strip())
        if code:
            ratio = difflib.SequenceMatcher(None, code, old, autojunk=False).ratio()
            if ratio >= 0.75:
                scored.append((ratio, i + 1, code))
    return sorted(scored, reverse=True)[:count]


def check_row(row, tree, history):
    """(state, report lines, line to set) of one row; state is ok, stale or gone."""
    row_id, path, line_no, old = row[:4]
    number = int(line_no)
    full = os.path.join(tree, path)
    if not os.path.isfile(full):
        return "gone", ["GONE %s %s:%d (no such file)" % (row_id, path, number)], None
    lines = read_lines(full)
    holding = lines_holding(lines, old)
    others = [n for n in holding if n != number]
    if number in holding and not others:
        return "ok", ["OK %s %s:%d" % (row_id, path, number)], number

    # Where the text repeats, only the history tells which copy was drawn.
    if number in holding:
        moved, note = history.follow(row, lines)
        also = "text also on line%s %s" % ("s" if len(others) > 1 else "", ", ".join(map(str, others)))
        if moved == number:
            return "ok", ["OK %s %s:%d (%s, %s)" % (row_id, path, number, also, note)], number
        if moved is None and note.startswith("not followed: no committed"):
            return "ok", ["OK %s %s:%d (%s, row not committed yet, so its line is taken as set)"
                          % (row_id, path, number, also)], number
        report = ["STALE %s %s:%d holds a copy of its text, not the drawn line: %s" % (row_id, path, number, old),
                  "    %s" % also]
        report.append("    %s%s" % (note, ": the drawn line is now line %d" % moved if moved else ""))
        return "stale", report, moved

    now = code_part(lines[number - 1].strip()) if 0 < number <= len(lines) else "(past the end)"
    if not holding:
        report = ["GONE %s %s:%d no line holds its text: %s" % (row_id, path, number, old),
                  "    line %d now: %s" % (number, now)]
        for ratio, similar, code in similar_lines(lines, old):
            report.append("    similar, not the text: line %d (%.2f): %s" % (similar, ratio, code))
        return "gone", report, None
    moved, note = history.follow(row, lines)
    report = ["STALE %s %s:%d does not hold its text: %s" % (row_id, path, number, old),
              "    line %d now: %s" % (number, now),
              "    nearest lines holding the text: %s" % nearest_text(holding, number),
              "    %s%s" % (note, ": the drawn line is now line %d" % moved if moved else "")]
    return "stale", report, moved


def check(tree, table, wanted):
    rows = read_table(table)
    if wanted:
        missing = sorted(set(wanted) - set(r[0] for r in rows))
        if missing:
            print("FAIL table check: no row %s" % ", ".join(missing))
            return 1
        rows = [r for r in rows if r[0] in wanted]
    history = History(table)
    states = {"ok": 0, "stale": 0, "gone": 0}
    for row in rows:
        state, report, _ = check_row(row, tree, history)
        states[state] += 1
        print("\n".join(report))
    print("table check: %d rows, %d hold their text on their line, %d stale, %d gone"
          % (len(rows), states["ok"], states["stale"], states["gone"]))
    return 0 if states["ok"] == len(rows) else 1


def renumber(tree, table, written):
    """Sets each stale row to the line its drawn line was followed to."""
    history = History(table)
    out = []
    changed = 0
    for text in read_lines(table):
        fields = text.split("\t")
        if text and not text.startswith("#") and not text.startswith("id\t") and len(fields) >= 5:
            state, _, moved = check_row(fields, tree, history)
            if state == "stale" and moved is not None:
                print("%s %s: line %s set to %d" % (fields[0], fields[1], fields[2], moved))
                fields[2] = str(moved)
                text = "\t".join(fields)
                changed += 1
            elif state != "ok":
                print("%s %s: line %s left, not followed (see mutate.py check)" % (fields[0], fields[1], fields[2]))
        out.append(text)
    with open(written, "w") as handle:
        handle.write("\n".join(out))
    print("%d rows renumbered" % changed)
    return 0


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
        lines = read_lines(full)
        holding = lines_holding(lines, old)
        if not holding:
            print("line gone: %s:%s" % (path, line_no))
            return 3

        # A row names its line. Where the line no longer holds the text, the
        # nearest copy of the text can be another statement, so the row is
        # refused until its line number is set again.
        if line_no == "-":
            if len(holding) != 1:
                print("text on %d lines of %s: %s" % (len(holding), path, ", ".join(map(str, holding))))
                return 4
            number = holding[0]
        else:
            number = int(line_no)
            if number not in holding:
                print("stale line: %s:%d does not hold the old text, which is on line %s"
                      % (path, number, nearest_text(holding, number)))
                return 4
        index = number - 1
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + new
        open(full, "w").write("\n".join(lines))
        return 0
    if len(argv) == 6 and argv[1] == "holds":
        tree, path, line_no, old = argv[2:]
        lines = read_lines("%s/%s" % (tree, path))
        if int(line_no) in lines_holding(lines, old):
            return 0
        print("line %s of %s does not hold the old text" % (line_no, path))
        return 3
    if len(argv) >= 4 and argv[1] == "check":
        return check(argv[2], argv[3], argv[4:])
    if len(argv) in (4, 5) and argv[1] == "renumber":
        return renumber(argv[2], argv[3], argv[4] if len(argv) == 5 else argv[3])
    sys.stderr.write(USAGE)
    return 2


if __name__ == "__main__":
    sys.exit(main(sys.argv))

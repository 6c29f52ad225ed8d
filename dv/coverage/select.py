#!/usr/bin/env python3
import argparse
import re
import sys

SEP_KEY = "\x01"
SEP_VALUE = "\x02"


def parse_key(key):
    fields = []
    for item in key.split(SEP_KEY):
        if item:
            name, _, value = item.partition(SEP_VALUE)
            fields.append([name, value])
    return fields


def read_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            where, _, reason = text.partition(" ")
            reason = reason.strip()
            file_name, _, lines = where.partition(":")
            if lines == "function":
                name, _, reason = reason.partition(" ")
                reason = reason.strip()
                if not name or not reason:
                    sys.exit(f"{path}:{number}: a function exclusion needs FILE:function NAME and a reason")
                rules.append((file_name, ("function", name), None, reason, number))
                continue
            if not reason or not lines:
                sys.exit(f"{path}:{number}: an exclusion needs FILE:LINES, FILE:/PATTERN/ or "
                         "FILE:function NAME, and a reason")
            if lines.startswith("/") and lines.endswith("/") and len(lines) > 1:
                rules.append((file_name, None, re.compile(lines[1:-1]), reason, number))
            else:
                first, _, last = lines.partition("-")
                rules.append((file_name, (int(first), int(last or first)), None, reason, number))
    return rules


def function_span(text, name):
    """First and last line of the function NAME in the source lines."""
    start = re.compile(r"^\s*function\b.*\b" + re.escape(name) + r"\s*;")
    first = None
    for number, line in enumerate(text, 1):
        if first is None and start.search(line):
            first = number
        elif first is not None and re.match(r"^\s*endfunction\b", line):
            return (first, number)
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True, help="repository root")
    parser.add_argument("--folder", action="append", help="design folder, relative to the root (rtl/core/ and rtl/include/ unless given)")
    parser.add_argument("--exclusions", help="exclusion list")
    parser.add_argument("--excluded", help="where to list the excluded points")
    parser.add_argument("input")
    parser.add_argument("output")
    args = parser.parse_args()
    folders = tuple(args.folder or ["rtl/core/", "rtl/include/"])

    root = args.root.rstrip("/") + "/"
    rules = read_exclusions(args.exclusions) if args.exclusions else []
    used = set()
    sources = {}
    excluded = []
    kept = 0
    line_form = re.compile(r"^C '(.*)' (\d+)$")

    with open(args.input) as source, open(args.output, "w") as out:
        out.write("# SystemC::Coverage-3\n")
        for text in source:
            text = text.rstrip("\n")
            if text.startswith("#") or not text:
                continue
            match = line_form.match(text)
            if not match:
                sys.exit(f"unparsed line in {args.input}: {text[:80]!r}")
            fields = parse_key(match.group(1))
            values = dict(fields)
            path = values.get("f", "")
            if path.startswith(root):
                path = path[len(root):]
            if not path.startswith(folders):
                continue
            line = int(values.get("l", "0"))

            rule_hit = None
            for rule in rules:
                file_name, span, pattern, reason, number = rule
                if file_name != path:
                    continue
                if path not in sources:
                    with open(root + path) as design:
                        sources[path] = design.read().split("\n")
                if span and span[0] == "function":
                    span = function_span(sources[path], span[1])
                    if span is None:
                        sys.exit(f"{args.exclusions}:{number}: no function {rule[1][1]} in {path}")
                if span and span[0] <= line <= span[1]:
                    rule_hit = rule
                elif pattern:
                    text_line = sources[path][line - 1] if 0 < line <= len(sources[path]) else ""
                    if pattern.search(text_line):
                        rule_hit = rule
                if rule_hit:
                    break
            if rule_hit:
                used.add(rule_hit[4])
                excluded.append(f"{path}:{line} {values.get('page', '').split('/')[0]} "
                                f"{values.get('o', '')} count {match.group(2)}: {rule_hit[3]}")
                continue

            # One set of points per module, whatever the build or instance
            rebuilt = []
            for name, value in fields:
                if name == "h":
                    continue
                if name == "f":
                    value = path
                if name == "page":
                    value = value.split("/")[0]
                rebuilt.append(SEP_KEY + name + SEP_VALUE + value)
            out.write(f"C '{''.join(rebuilt)}' {match.group(2)}\n")
            kept += 1

    if args.excluded:
        with open(args.excluded, "w") as handle:
            handle.write("\n".join(sorted(set(excluded))) + ("\n" if excluded else ""))
    for file_name, _, _, reason, number in rules:
        if number not in used:
            print(f"exclusion on line {number} matches no point: {file_name} ({reason})")
    if kept == 0:
        sys.exit(f"no coverage point of {' or '.join(folders)} in {args.input}")


if __name__ == "__main__":
    main()

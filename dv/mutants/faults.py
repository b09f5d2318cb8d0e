#!/usr/bin/env python3
"""Candidate lines and one-line faults for the mutant table."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

# Fault operators, in the order they are tried
OPERATORS = ["eq_ne", "and_or", "const_plus_one", "negate_condition", "index_off_by_one", "swap_neighbour"]

DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|int|integer|genvar|localparam|parameter|typedef|input|output|inout|import|"
    r"export|package|endpackage|module|endmodule|function|endfunction|task|endtask|interface|endinterface|"
    r"struct|enum|union|`|always_ff|always_comb|always_latch|always|initial|final|generate|endgenerate|"
    r"default\s*:\s*;|begin|end\b|endcase|else\s*begin|\)|\}|assert|assume|cover|property|endproperty|"
    r"sequence|endsequence|bind)"
)
TYPED_DECLARATION = re.compile(r"^[A-Za-z_]\w*(::\w+)?(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*(\s*\[[^\]]*\])*\s*(,|;|=)")
CONTROL_NAME = re.compile(
    r"(valid|ready|grant|enable|_en\b|state|busy|stall|flush|wait|full|empty|hit|miss|kill|ack|req|"
    r"release|eligible|alloc|retire|commit|drain|urgent|fault|older|before|select|onehot|head|tail|wrap|count)"
)


def strip_comment(line):
    return re.sub(r"//.*$", "", line)


def candidate_lines(path):
    """Yield (number, text) of lines that hold logic."""
    in_ports = False
    in_enum = False
    in_block_comment = False
    depth = 0
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw
        if in_block_comment:
            if "*/" not in line:
                continue
            line = line.split("*/", 1)[1]
            in_block_comment = False
        if "/*" in line:
            before, _, after = line.partition("/*")
            if "*/" not in after:
                in_block_comment = True
            line = before
        code = strip_comment(line).strip()
        if not code:
            continue

        # Skip the port and parameter lists of a module
        if re.match(r"^module\b", code):
            in_ports = True
            depth = 0
        if in_ports:
            depth += code.count("(") - code.count(")")
            if code.endswith(");") and depth <= 0:
                in_ports = False
            continue
        # Skip the members of an enum
        if re.search(r"\benum\b", code) and "}" not in code:
            in_enum = True
            continue
        if in_enum:
            if "}" in code:
                in_enum = False
            continue
        if re.match(r"^(function|task)\b", code):
            continue
        if DECLARATION.match(code) or TYPED_DECLARATION.match(code):
            continue
        if re.match(r"^\.\w+\s*\(", code) or re.match(r"^\w+\s+#?\(?$", code) or code.endswith("("):
            continue
        yield number, raw


def line_class(code):
    """Control for conditions and control signals, data otherwise."""
    if re.search(r"\b(if|case|unique|priority)\b|\?", code):
        return "control"
    target = re.split(r"<=|=", code, maxsplit=1)[0]
    if CONTROL_NAME.search(target) or re.search(r"\breturn\b", code) and CONTROL_NAME.search(code):
        return "control"
    return "data"


def replace_span(code, start, end, text):
    return code[:start] + text + code[end:]


def fault_eq_ne(code, _declared):
    for match in re.finditer(r"(?<![=!<>])(==|!=)(?!=)", code):
        return replace_span(code, match.start(), match.end(), "!=" if match.group(1) == "==" else "==")
    return None


def fault_and_or(code, _declared):
    body = code.split("=", 1)[1] if re.search(r"(?<![=!<>])=(?!=)", code) else code
    offset = len(code) - len(body)
    for match in re.finditer(r"&&|\|\||(?<![&|~^'])&(?![&=])|(?<![|~^'])\|(?![|=])", body):
        token = match.group(0)
        left = body[: match.start()].rstrip()
        if token in ("&", "|") and (not left or left[-1] in "({,?:=!"):
            continue
        swap = {"&&": "||", "||": "&&", "&": "|", "|": "&"}[token]
        return replace_span(code, offset + match.start(), offset + match.end(), swap)
    return None


def fault_const_plus_one(code, _declared):
    for match in re.finditer(r"(\d+)'([bdh])([0-9a-fA-F_]+)|'([01])\b|(?<![\w'.\[])(\d+)(?![\w'])", code):
        if match.group(1):
            width, base, digits = int(match.group(1)), match.group(2), match.group(3).replace("_", "")
            value = int(digits, {"b": 2, "d": 10, "h": 16}[base])
            new = (value + 1) % (1 << width)
            text = {"b": format(new, "b"), "d": str(new), "h": format(new, "x")}[base]
            return replace_span(code, match.start(), match.end(), f"{width}'{base}{text}")
        if match.group(4):
            return replace_span(code, match.start(), match.end(), "'1" if match.group(4) == "0" else "'0")
        if match.group(5):
            start = match.start(5)
            if code[:start].rstrip().endswith(("[", ":")):
                continue
            return replace_span(code, start, match.end(5), str(int(match.group(5)) + 1))
    return None


def fault_negate_condition(code, _declared):
    match = re.search(r"\bif\s*\(", code)
    if match:
        depth = 0
        for position in range(match.end() - 1, len(code)):
            depth += {"(": 1, ")": -1}.get(code[position], 0)
            if depth == 0:
                inner = code[match.end(): position]
                return code[: match.end()] + "!(" + inner + ")" + code[position:]
    match = re.search(r"(=|return)\s*([^;?]+?)\s*\?", code)
    if match:
        condition = match.group(2)
        return replace_span(code, match.start(2), match.end(2), f"!({condition})")
    return None


def fault_index_off_by_one(code, _declared):
    for match in re.finditer(r"(\w)\[([A-Za-z_]\w*(\.\w+)?)\]", code):
        if match.group(2) in ("PIPE_COUNT",):
            continue
        return replace_span(code, match.start(2), match.end(2), f"{match.group(2)} + 1")
    return None


def fault_swap_neighbour(code, declared):
    match = re.search(r"\[([01])\]", code)
    if match and len(re.findall(r"\[[01]\]", code)) == 1:
        return replace_span(code, match.start(1), match.end(1), "1" if match.group(1) == "0" else "0")
    for match in re.finditer(r"\b(\w+)_q\b", code):
        if f"{match.group(1)}_d" in declared and match.start() > code.find("="):
            return replace_span(code, match.start(), match.end(), f"{match.group(1)}_d")
    return None


FAULTS = {
    "eq_ne": fault_eq_ne,
    "and_or": fault_and_or,
    "const_plus_one": fault_const_plus_one,
    "negate_condition": fault_negate_condition,
    "index_off_by_one": fault_index_off_by_one,
    "swap_neighbour": fault_swap_neighbour,
}


def faults_for(raw, declared):
    """Every (operator, new line) that applies to one line."""
    comment = ""
    match = re.search(r"//.*$", raw)
    if match:
        comment = match.group(0)
    code = strip_comment(raw).rstrip()
    found = []
    for name in OPERATORS:
        new = FAULTS[name](code, declared)
        if new is not None and new != code:
            found.append((name, (new + (" " + comment if comment else "")).strip()))
    return found


def declared_names(path):
    return set(re.findall(r"\b(\w+)\b", Path(path).read_text()))


def changed_lines(path, revision):
    """Numbers of the lines of path that were added or changed since revision."""
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", path], capture_output=True, text=True, check=True)
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff.stdout, re.MULTILINE):
        start, count = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(start, start + count))
    return numbers


def command_candidates(args):
    """Print unit, file, line, class and target of every line with a fault."""
    taken = set()
    if args.table and Path(args.table).exists():
        for row in Path(args.table).read_text().splitlines():
            if row.startswith("#") or row.startswith("id\t") or not row.strip():
                continue
            fields = row.split("\t")
            taken.add((fields[2], fields[3]))
    for row in Path(args.units).read_text().splitlines():
        if row.startswith("#") or not row.strip():
            continue
        unit, path, target = row.split()
        if args.unit and unit not in args.unit:
            continue
        if args.file and path not in args.file:
            continue
        declared = declared_names(path)
        changed = changed_lines(path, args.changed_since) if args.changed_since else None
        for number, raw in candidate_lines(path):
            if changed is not None and number not in changed:
                continue
            if (path, str(number)) in taken or not faults_for(raw, declared):
                continue
            print(f"{unit}\t{path}\t{number}\t{line_class(strip_comment(raw))}\t{target}")


def command_emit(args):
    """Append one row for each drawn line to the table."""
    table = Path(args.table)
    next_id = 1
    used = {name: 0 for name in OPERATORS}
    if table.exists():
        for row in table.read_text().splitlines():
            # Skip the ids of rows that left, which the header still names
            for named in re.findall(r"\bm(\d{3})\b", row):
                next_id = max(next_id, int(named) + 1)
            match = re.match(r"^m(\d+)\t", row)
            if match:
                next_id = max(next_id, int(match.group(1)) + 1)
                operator = row.split("\t")[5]
                used[operator] = used.get(operator, 0) + 1
    else:
        table.write_text(
            "# Deliberate test bugs, one line each. run.py applies each to a copy of the repository in the build\n"
            "# folder and runs the named test; the repository's RTL is never changed.\n"
            "id\tunit\tfile\tline\tclass\toperator\told\tnew\ttarget\ttest\n"
        )
    rows = []
    for drawn in sys.stdin.read().splitlines():
        if not drawn.strip():
            continue
        unit, path, number, kind, target = drawn.split("\t")
        raw = Path(path).read_text().splitlines()[int(number) - 1]
        options = faults_for(raw, declared_names(path))

        # Take the operator used least so far, to spread the faults over the list
        operator, new = min(options, key=lambda option: (used[option[0]], OPERATORS.index(option[0])))
        used[operator] += 1
        rows.append(f"m{next_id:03d}\t{unit}\t{path}\t{number}\t{kind}\t{operator}\t{raw.strip()}\t{new}\t{target}\t-")
        next_id += 1
    with open(table, "a") as handle:
        for row in rows:
            handle.write(row + "\n")
    print(f"faults: {len(rows)} rows added to {table}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    candidates = commands.add_parser("candidates")
    candidates.add_argument("--units", required=True)
    candidates.add_argument("--table")
    candidates.add_argument("--unit", action="append")
    candidates.add_argument("--file", action="append")
    candidates.add_argument("--changed-since", help="only lines added or changed since this git revision")
    emit = commands.add_parser("emit")
    emit.add_argument("--table", required=True)
    args = parser.parse_args()
    if args.command == "candidates":
        command_candidates(args)
    else:
        command_emit(args)
    return 0


if __name__ == "__main__":
    sys.exit(main())

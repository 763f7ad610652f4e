#!/usr/bin/env python3
"""Line selection, fault operators and row application for the mutant table."""

import os
import re
import sys

COLUMNS = ["id", "unit", "file", "line", "old", "new", "class", "test", "status"]

# Lines that are never drawn: declarations, structure and loop headers.
SKIP = re.compile(
    r"^((module|endmodule|input|output|inout|wire|reg|integer|genvar|localparam|"
    r"parameter|function|endfunction|task|endtask|generate|endgenerate|endcase|"
    r"always|initial|for|while)\b|`|\)|\.|((end\s+)?else|begin|end)\b\s*"
    r"(begin\b\s*)?(:\s*\w+)?$)"
)

# Signals whose logic counts as control.
CONTROL_NAME = re.compile(
    r"(state|valid|ready|credit|crd|grant|gnt|req|full|empty|busy|stall|fence)",
    re.IGNORECASE,
)

CONDITION = re.compile(r"(end\s+)?(else\s+)?(if|case|casez|casex)\s*\(")
CASE_LABEL = re.compile(r"[\w']+(\s*,\s*[\w']+)*\s*:(?![:=])\s*")
ASSIGNMENT = re.compile(
    r"(assign\s+)?(?P<lhs>[\w.]+(\[[^\]]*\])*|\{[^}]*\})\s*(?P<op><=|=)(?!=)\s*"
)


def matching_paren(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def regions(line):
    """Return (spans, lhs, is_condition): the parts of the line a fault may touch."""
    spans = []
    lhs = ""
    is_condition = False
    rest_start = 0
    match = CONDITION.match(line)
    if match:
        open_paren = match.end() - 1
        close_paren = matching_paren(line, open_paren)
        if close_paren < 0:
            return [], "", False
        condition = line[open_paren + 1 : close_paren]
        # A condition on parameters only is a generate choice, and one on the reset
        # alone would be caught by any test, so neither is drawn.
        if not re.search(r"\b[a-z]\w*", condition) or re.fullmatch(r"!?rst_n", condition):
            return [], "", False
        spans.append((open_paren + 1, close_paren))
        is_condition = True
        rest_start = close_paren + 1
    rest = line[rest_start:]
    stripped = rest.lstrip()
    offset = rest_start + len(rest) - len(stripped)
    label = CASE_LABEL.match(stripped)
    if label and not is_condition:
        offset += label.end()
        stripped = stripped[label.end() :]
    assign = ASSIGNMENT.match(stripped)
    if assign:
        lhs = assign.group("lhs")
        spans.append((offset + assign.end(), len(line)))
    return spans, lhs, is_condition


def constant_parts(line):
    """Spans of part-selects ([W-1:0]) and replication counts ({(N-1){...}}), never mutated."""
    blocked = []
    for pattern in (r"\[[^\[\]]*:[^\[\]]*\]", r"\{\s*(\([^{}]*\)|\w+)\s*(?=\{)"):
        for match in re.finditer(pattern, line):
            blocked.append((match.start(), match.end()))
    return blocked


# Fault operators in their fixed order. Each is (name, pattern, replacement).
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<\-])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![>\-])>(?![>=])", ">="),
    ("le-to-lt", r"<=", "<"),
    ("ge-to-gt", r">=", ">"),
    ("plus-one-to-minus", r"\+\s*1(?!['\d])", "- 1"),
    ("minus-one-to-plus", r"-\s*1(?!['\d])", "+ 1"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("bitand-to-bitor", r"(?<![&~])&(?![&])", "|"),
    ("bitor-to-bitand", r"(?<![|~])\|(?![|])", "&"),
    ("drop-not", r"~(?![&|^])", ""),
    ("drop-lognot", r"!(?!=)", ""),
]


def mutate(line):
    """Apply the first operator that changes the line. Returns (new, name) or None."""
    spans, _, is_condition = regions(line)
    if not spans:
        return None
    blocked = constant_parts(line)
    for name, pattern, replacement in OPERATORS:
        for start, end in spans:
            for match in re.finditer(pattern, line[start:end]):
                at = start + match.start()
                if any(b_start <= at < b_end for b_start, b_end in blocked):
                    continue
                new = line[:at] + replacement + line[start + match.end() :]
                if new != line:
                    return new, name
    if is_condition and re.match(r"(end\s+)?(else\s+)?if\b", line):
        open_paren = line.index("(")
        close_paren = matching_paren(line, open_paren)
        inner = line[open_paren + 1 : close_paren]
        new = line[: open_paren + 1] + "!(" + inner + ")" + line[close_paren:]
        return new, "invert-condition"
    return None


def classify(line):
    _, lhs, is_condition = regions(line)
    if is_condition or CONTROL_NAME.search(lhs):
        return "control"
    return "data"


def code_lines(path):
    """Yield (number, stripped text) for lines outside comments."""
    in_block = False
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.rstrip("\n")
            if in_block:
                if "*/" in text:
                    in_block = False
                continue
            if text.strip().startswith("/*"):
                in_block = "*/" not in text
                continue
            text = re.sub(r"//.*$", "", text).strip()
            if text and "\t" not in text:
                yield number, text


def list_candidates(rtl_dir):
    files = []
    for base, _, names in os.walk(rtl_dir):
        files += [os.path.join(base, n) for n in names if n.endswith((".v", ".sv"))]
    for path in sorted(files):
        for number, text in code_lines(path):
            if SKIP.match(text):
                continue
            if mutate(text) is not None:
                print(f"{path}\t{number}")


def read_table(table):
    with open(table, encoding="utf-8") as handle:
        rows = [line.rstrip("\n").split("\t") for line in handle if line.strip()]
    if not rows or rows[0] != COLUMNS:
        sys.exit(f"mutate: {table} does not start with the header {COLUMNS}")
    return rows[1:]


def pick(table, unit, target, count):
    rows = read_table(table)
    taken = {(row[2], row[3]) for row in rows}
    next_id = 1 + max([int(row[0][1:]) for row in rows] or [0])
    quota = {"control": (count + 1) // 2, "data": count // 2}
    added = []
    for entry in sys.stdin:
        path, number = entry.rstrip("\n").split("\t")
        if (path, number) in taken:
            continue
        text = dict(code_lines(path))[int(number)]
        kind = classify(text)
        if quota[kind] == 0:
            continue
        new, _ = mutate(text)
        quota[kind] -= 1
        added.append([f"M{next_id:03d}", unit, path, number, text, new, kind, target, "drawn"])
        next_id += 1
        if not any(quota.values()):
            break
    if any(quota.values()):
        sys.exit(f"mutate: not enough candidate lines, short by {quota}")
    with open(table, "a", encoding="utf-8") as handle:
        for row in added:
            handle.write("\t".join(row) + "\n")
    for row in added:
        print(f"{row[0]} {row[6]:7} {row[2]}:{row[3]}  {row[4]}  ->  {row[5]}")


def apply(path, number, old, new):
    """Apply a row to a copy. Exit 0 applied, 3 line gone."""
    with open(path, encoding="utf-8") as handle:
        lines = handle.readlines()
    code = dict(code_lines(path))
    matches = [n for n, text in code.items() if text == old]
    if not matches:
        print("line gone")
        sys.exit(3)
    # the line may have moved, so take the copy nearest to its recorded place
    index = min(matches, key=lambda n: abs(n - number)) - 1
    line = lines[index]
    at = line.index(old)
    lines[index] = line[:at] + new + line[at + len(old) :]
    with open(path, "w", encoding="utf-8") as handle:
        handle.writelines(lines)
    print(f"applied at line {index + 1}")


def main():
    if len(sys.argv) >= 2 and sys.argv[1] == "list" and len(sys.argv) == 3:
        list_candidates(sys.argv[2])
    elif len(sys.argv) == 6 and sys.argv[1] == "pick":
        pick(sys.argv[2], sys.argv[3], sys.argv[4], int(sys.argv[5]))
    elif len(sys.argv) == 6 and sys.argv[1] == "apply":
        apply(sys.argv[2], int(sys.argv[3]), sys.argv[4], sys.argv[5])
    else:
        sys.exit("usage: mutate.py list DIR | pick TABLE UNIT TARGET COUNT | "
                 "apply FILE LINE OLD NEW")


if __name__ == "__main__":
    main()

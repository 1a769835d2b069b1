#!/usr/bin/env python3
"""Candidate lines and one-line faults for the mutation table."""
import re
import sys

# Fixed operator list, tried in this order on each drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r" >= ", " > "),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r" \^ ", " | "),
    (r"!(?!=)", ""),
    (r"~", ""),
]

SKIP = re.compile(
    r"^\s*(//|`|input|output|inout|logic|localparam|parameter|typedef|import|module|endmodule|"
    r"function|endfunction|genvar|assert|cover|\.|\)|\(|end|begin|case|default)"
)
CONTROL = re.compile(r"if \(|valid|ready|state|count|ptr|seq|credit|first|last|ack|nak|full|empty|lock")


def fault(line):
    code = line.split("//")[0]
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            start, end = match.span()
            return line[:start] + replacement + line[end:]
    return None


def drawn(table):
    """File and old text of every row in the table."""
    texts = set()
    with open(table) as rows:
        for row in rows:
            fields = row.rstrip("\n").split("\t")
            if not row.startswith("#") and len(fields) == 8:
                texts.add((fields[3], fields[5]))
    return texts


def candidates(paths, table=None):
    texts = drawn(table) if table else set()
    for path in paths:
        depth = 0
        with open(path) as source:
            for number, line in enumerate(source, 1):
                text = line.rstrip("\n")
                code = text.split("//")[0]
                # Skip assertion macros, including their continuation lines
                if depth > 0 or "`CLL_" in code:
                    depth += code.count("(") - code.count(")")
                    continue
                if SKIP.match(text) or re.match(r"\s*for \(", text):
                    continue
                if fault(text) is None:
                    continue
                # Rows are found by their text, since edits move their lines,
                # so a line that reads as a row's old text in the same file is
                # that row's line or its twin and is not drawn again
                if (path, text.strip()) in texts:
                    continue
                kind = "control" if CONTROL.search(text) else "data"
                print(f"{kind}\t{path}\t{number}")


def apply(path, number):
    with open(path) as source:
        lines = source.read().split("\n")
    old = lines[number - 1]
    new = fault(old)
    print(f"{old.strip()}\t{new.strip()}")


if __name__ == "__main__":
    if sys.argv[1] == "candidates" and sys.argv[2] == "--table":
        candidates(sys.argv[4:], sys.argv[3])
    elif sys.argv[1] == "candidates":
        candidates(sys.argv[2:])
    elif sys.argv[1] == "fault":
        apply(sys.argv[2], int(sys.argv[3]))

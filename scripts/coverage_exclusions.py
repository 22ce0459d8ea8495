#!/usr/bin/env python3
"""Check that every coverage exclusion still names the code its row was written for."""

import re
import sys
from pathlib import Path

KINDS = ("line", "branch", "toggle", "all")


def normal(text):
    return " ".join(text.split())


def read(table, root=Path(".")):
    """Rows as (file, first, last, kind), and the problems found."""
    rows = []
    problems = []
    sources = {}
    if not table.is_file():
        return rows, [f"{table} is missing"]

    for number, text in enumerate(table.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        where = f"{table} line {number}"
        cols = text.split("\t")
        if len(cols) != 6 or not cols[5].strip() or cols[2] not in KINDS or not cols[3].strip():
            problems.append(f"{where}: needs file, lines, kind, first text, last text and reason")
            continue
        path, span, kind, first_text, last_text, _ = cols
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", span)
        if not match:
            problems.append(f"{where}: lines must be n or a-b, not '{span}'")
            continue
        first = int(match.group(1))
        last = int(match.group(2) or first)
        if last < first:
            problems.append(f"{where}: range {span} runs backwards")
            continue
        if (last > first) != bool(last_text.strip()):
            problems.append(f"{where}: a range needs the text of its last line, a single line none")
            continue

        if path not in sources:
            source = root / path
            sources[path] = [normal(line) for line in source.read_text().splitlines()] \
                if source.is_file() else None
        lines = sources[path]
        if lines is None:
            problems.append(f"{where}: {path} is missing")
            continue

        # Both ends must read as written, else the row now covers other code
        moved = False
        ends = [(first, first_text)] + ([(last, last_text)] if last > first else [])
        for line, expected in ends:
            actual = lines[line - 1] if line <= len(lines) else "(past the end of the file)"
            if actual != normal(expected):
                now = [str(k + 1) for k, text in enumerate(lines) if text == normal(expected)]
                hint = f"that text is now at line {', '.join(now)}" if now else "that text is gone"
                problems.append(f"{where}: {path} line {line} reads '{actual}', "
                                f"not '{normal(expected)}' ({hint})")
                moved = True
        if not moved:
            rows.append((path, first, last, kind))
    return rows, problems


def main():
    table = Path(sys.argv[1] if len(sys.argv) > 1 else "dv/coverage/exclusions.tsv")
    rows, problems = read(table)
    for problem in problems:
        print(f"FAIL {problem}")
    if problems:
        sys.exit(1)
    if not rows:
        print(f"FAIL {table}: no exclusions read")
        sys.exit(1)
    print(f"PASS {len(rows)} exclusions name the code of their reasons")


if __name__ == "__main__":
    main()

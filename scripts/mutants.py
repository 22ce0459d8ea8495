#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table and run the active rows."""

import argparse
import concurrent.futures
import csv
import hashlib
import os
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "active"]
EXCLUDED = {"bsq_pkg.sv", "bsq_decoder.sv", "bsq_ram_1p.sv", "bsq_ram_1r1w.sv", "bsq_reset_sync.sv"}
CONTROL_OPERATORS = ["invert_condition", "swap_and_or", "eq_neq", "drop_term", "off_by_one", "stuck_at"]
OTHER_OPERATORS = ["off_by_one", "drop_term", "stuck_at", "swap_and_or", "eq_neq", "invert_condition"]

CONDITION = re.compile(r"\bif\s*\(|\?|\bcase[zx]?\s*\(|&&|\|\||==|!=")
ASSIGNMENT = re.compile(r"(<=|(?<![=!<>])=(?!=))")
TERM = r"(?:[!~]?(?:\((?:[^()]|\([^()]*\))*\)|[A-Za-z_][\w.]*(?:\[[^\]]*\])*(?:\.[A-Za-z_]\w*)*|\d*'[hdbHDB]?[0-9a-fA-F_]+))"


def strip_comment(text):
    return text.split("//", 1)[0]


def candidate_lines(path):
    """Lines of always blocks and assigns outside assertions, with their kind."""
    lines = path.read_text().split("\n")
    result = []
    skip_depth = 0
    ifdef_depth = 0
    in_always = False
    always_depth = 0
    always_started = False
    in_assign = False
    in_initial = False
    initial_depth = 0
    for number, raw in enumerate(lines, start=1):
        text = strip_comment(raw)
        stripped = text.strip()

        # Assertions and simulation-only code
        if re.match(r"`ifn?def\b", stripped):
            if skip_depth:
                skip_depth += 1
            elif re.match(r"`ifndef\s+SYNTHESIS\b", stripped):
                skip_depth = 1
            else:
                ifdef_depth += 1
            continue
        if stripped.startswith("`endif"):
            if skip_depth:
                skip_depth -= 1
            elif ifdef_depth:
                ifdef_depth -= 1
            continue
        if skip_depth or stripped.startswith("`"):
            continue

        words = re.findall(r"\b\w+\b", text)
        if not in_always and not in_initial and re.match(r"initial\b", stripped):
            in_initial = True
            initial_depth = 0
        if in_initial:
            initial_depth += words.count("begin") - words.count("end")
            if initial_depth <= 0 and (stripped.endswith(";") or "end" in words):
                in_initial = False
            continue

        inside = False
        if not in_always and re.match(r"always(_ff|_comb|_latch)?\b", stripped):
            in_always = True
            always_depth = 0
            always_started = False
            in_reset = False
        if in_always:
            inside = True
            reset_line = False
            if not in_reset and re.search(r"\bif\s*\(\s*!\s*rst_ni\s*\)", text):
                reset_line = True
                in_reset = "begin" in words
                reset_depth = always_depth
            lowest = always_depth
            for word in words:
                if word == "begin":
                    always_depth += 1
                    always_started = True
                elif word == "end":
                    always_depth -= 1
                    lowest = min(lowest, always_depth)

            # Reset values are left alone: a fault there is mostly overwritten
            # before use and says little about the tests.
            if reset_line:
                inside = False
            elif in_reset:
                if lowest <= reset_depth:
                    in_reset = False
                    inside = not re.match(r"end\s*$", stripped)
                else:
                    inside = False
            if (always_started and always_depth <= 0) or (not always_started and stripped.endswith(";")
                                                          and not re.match(r"always", stripped)):
                in_always = False
        elif re.match(r"assign\b", stripped):
            inside = True
            in_assign = not stripped.endswith(";")
        elif in_assign:
            inside = True
            in_assign = not stripped.endswith(";")

        if not inside or "\t" in raw or not stripped or re.search(r"\bunused\w*\s*=", text):
            continue
        if re.match(r"(always|begin|end|else\s*$|default\s*:\s*;|logic\b)", stripped):
            if not re.match(r"(always\w*\s*@?.*\bif\b|end\s+else\s+if\b)", stripped):
                continue
        kind = "control" if CONDITION.search(text) else "other"
        if kind == "other" and not ASSIGNMENT.search(text):
            continue
        result.append((number, raw, kind))
    return result


def invert_condition(text):
    match = re.search(r"\bif\s*\(", text)
    if not match:
        return None
    start = match.end()
    depth = 1
    position = start
    while position < len(text) and depth:
        if text[position] == "(":
            depth += 1
        elif text[position] == ")":
            depth -= 1
        position += 1
    if depth:
        return None
    condition = text[start:position - 1]
    return text[:start] + "!(" + condition + ")" + text[position - 1:]


def swap_and_or(text):
    code = strip_comment(text)
    if "&&" in code:
        return text.replace("&&", "||", 1)
    if "||" in code:
        return text.replace("||", "&&", 1)
    return None


def eq_neq(text):
    code = strip_comment(text)
    match = re.search(r"(?<![=!<>])(==|!=)(?!=)", code)
    if not match:
        return None
    swapped = "!=" if match.group(1) == "==" else "=="
    return text[:match.start()] + swapped + text[match.end():]


def off_by_one(text):
    code = strip_comment(text)
    # Constants in bit selects and cast widths change widths, not logic, so they are skipped
    masked = re.sub(r"\[[^\]]*\]|\([^()]*\)'", lambda m: " " * len(m.group(0)), code)
    for match in re.finditer(r"(\d+)'([dhbDHB])([0-9a-fA-F_]+)|(?<![\w'$.])(\d+)(?![\w'.])", masked):
        if match.group(4) is not None:
            value = int(match.group(4))
            replacement = str(value + 1)
        else:
            width = int(match.group(1))
            base = {"d": 10, "h": 16, "b": 2}[match.group(2).lower()]
            value = int(match.group(3).replace("_", ""), base)
            new_value = value + 1 if value + 1 < (1 << width) else value - 1
            digits = {10: str(new_value), 16: format(new_value, "X"), 2: format(new_value, "b")}[base]
            replacement = f"{width}'{match.group(2)}{digits}"
        return text[:match.start()] + replacement + text[match.end():]
    return None


def drop_term(text):
    code = strip_comment(text)
    matches = list(re.finditer(r"\s(&&|\|\||&|\||\+|\^)\s+" + TERM + r"(?=\s*[);,:?]|\s*$|\s+(?:&&|\|\||&|\||\+|\^))",
                               code))
    if not matches:
        return None
    match = matches[-1]
    return text[:match.start()] + text[match.end():]


def stuck_at(text):
    code = strip_comment(text)
    match = re.match(r"^(\s*(?:assign\s+)?[\w.\[\]:+\- ]+?\s*(?:<=|=)\s*)(.+?)(;\s*)$", code)
    if not match or "==" in match.group(1):
        return None
    value = "'1" if match.group(2).strip() in ("'0", "0", "1'b0") else "'0"
    return match.group(1) + value + match.group(3)


OPERATORS = {
    "invert_condition": invert_condition,
    "swap_and_or": swap_and_or,
    "eq_neq": eq_neq,
    "off_by_one": off_by_one,
    "drop_term": drop_term,
    "stuck_at": stuck_at,
}


def read_table(path):
    """Rows of the table, and its leading comment lines."""
    if not path.exists():
        return [], []
    lines = path.read_text().splitlines()
    comments = [line for line in lines if line.startswith("#")]
    body = [line for line in lines if not line.startswith("#")]
    reader = csv.DictReader(body, delimiter="\t", quoting=csv.QUOTE_NONE)
    if reader.fieldnames != COLUMNS:
        sys.exit(f"{path}: header is not {' '.join(COLUMNS)}")
    return list(reader), comments


def write_table(path, rows, comments):
    path.parent.mkdir(parents=True, exist_ok=True)
    with path.open("w", newline="") as handle:
        for line in comments:
            handle.write(line + "\n")
        writer = csv.DictWriter(handle, COLUMNS, delimiter="\t", quoting=csv.QUOTE_NONE,
                                escapechar=None, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def unit_tests(root):
    """Map each RTL file to its own unit testbench, else to the smallest one that lists it."""
    listings = []
    for listing in sorted(root.glob("dv/unit/*/tb.f")):
        files = [entry for entry in listing.read_text().split() if entry.startswith("rtl/")]
        listings.append(("unit_" + listing.parent.name, listing.parent.name, files))
    covering = {}
    for test, name, files in sorted(listings, key=lambda item: (len(item[2]), item[0]), reverse=True):
        for entry in files:
            if Path(entry).name not in EXCLUDED:
                covering[entry] = test
    for test, name, files in listings:
        own = f"rtl/bsq_{name}.sv"
        if own in files:
            covering[own] = test
    return covering


def shuffled(entries, seed):
    """All entries in the order shuf gives with a fixed random source made from the seed."""
    if not entries:
        return []
    source = b"".join(hashlib.sha256(f"{seed}:{block}".encode()).digest() for block in range(32768))
    with tempfile.NamedTemporaryFile() as random_source:
        random_source.write(source)
        random_source.flush()
        picked = subprocess.run(["shuf", f"--random-source={random_source.name}"],
                                input="\n".join(entries) + "\n", capture_output=True, text=True,
                                check=True)
    return picked.stdout.splitlines()


def draw(args):
    root = Path(args.root)
    table = Path(args.table)
    rows, comments = read_table(table)
    command = "python3 scripts/mutants.py " + " ".join(sys.argv[1:])
    if not comments:
        comments = ["# Generated by scripts/mutants.py. Later draws only add rows, and the active",
                    "# column (yes, no, known for a listed survivor, or waived with a reason) is set by hand when a",
                    "# unit's own tests first pass."]
    comments.append(f"# Draw: {command}")
    taken = {(row["file"], row["old"].strip()) for row in rows}
    covering = unit_tests(root)

    pools = {"control": [], "other": []}
    for path in sorted(root.glob("rtl/bsq_*.sv")):
        if path.name in EXCLUDED:
            continue
        relative = str(path.relative_to(root))
        for number, raw, kind in candidate_lines(path):
            if (relative, raw.strip()) in taken:
                continue
            pools[kind].append(f"{relative}:{number}")

    # Lines are taken in shuffled order, and a line that no operator fits
    # gives way to the next one, so each kind gets its full share.
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    top_map = dict(item.split("=", 1) for item in args.top_map)
    shares = {"control": (args.count + 1) // 2, "other": args.count // 2}
    if args.kind:
        shares = {args.kind: args.count}
    drawn = 0
    for kind, share in shares.items():
        order = CONTROL_OPERATORS if kind == "control" else OTHER_OPERATORS
        taken_here = 0
        for entry in shuffled(pools[kind], f"{args.seed}:{kind}"):
            if taken_here == share:
                break
            relative, number = entry.rsplit(":", 1)
            number = int(number)
            raw = (root / relative).read_text().split("\n")[number - 1]

            # Start the fixed operator list at a place set by the row id, so
            # the operators spread evenly, and take the first one that applies.
            start = (next_id - 1) % len(order)
            operator = None
            for name in order[start:] + order[:start]:
                new = OPERATORS[name](raw)
                if new is not None and new.strip() != raw.strip():
                    operator = name
                    break
            if operator is None:
                continue

            test = covering.get(relative, "top_" + top_map.get(path_unit(relative), args.top_test))
            rows.append({
                "id": str(next_id),
                "unit": path_unit(relative),
                "file": relative,
                "line": str(number),
                "kind": kind,
                "operator": operator,
                "old": raw.strip(),
                "new": new.strip(),
                "test": test,
                "active": "no",
            })
            next_id += 1
            taken_here += 1
        drawn += taken_here
    write_table(table, rows, comments)
    print(f"{drawn} rows drawn, {len(rows)} in {table}")


def path_unit(relative):
    return Path(relative).stem


def apply_row(tree, row):
    """Apply one row to a copy of the tree. Returns None or a reason it cannot be applied."""
    path = tree / row["file"]
    if not path.exists():
        return "file is gone"
    lines = path.read_text().split("\n")
    number = int(row["line"])
    if not (1 <= number <= len(lines) and lines[number - 1].strip() == row["old"]):
        # The file has moved on since the draw: take the copy of the line
        # nearest to where it was drawn
        matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if not matches:
            return "line is gone"
        number = min(matches, key=lambda match: abs(match - number))
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"]
    path.write_text("\n".join(lines))
    return None


def copy_tree(root, destination):
    if destination.exists():
        shutil.rmtree(destination)
    ignore = shutil.ignore_patterns("build", ".git", "__pycache__")
    shutil.copytree(root, destination, ignore=ignore, symlinks=True)


def read_result(path):
    if not path.exists():
        return "FAIL missing result"
    return path.read_text().strip().splitlines()[0] if path.read_text().strip() else "FAIL empty result"


def run_row(root, out, row, jobs_env):
    tree = out / f"m{int(row['id']):03d}"
    copy_tree(root, tree)
    problem = apply_row(tree, row)
    if problem:
        return row, "error", problem
    result = Path("build/test/results") / f"{row['test']}.result"
    subprocess.run(["make", "--no-print-directory", "-C", str(tree), "B=build", str(result)],
                   stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL, env=jobs_env)
    line = read_result(tree / result)

    # Only a failing test is a kill. A build error or a wall-clock time-out is not.
    if line.startswith("PASS"):
        return row, "survived", "test passed with the fault"
    if "model build failed" in line:
        return row, "error", "does not build"
    if "time-out" in line:
        return row, "error", "wall-clock time-out"
    if "missing result" in line:
        return row, "error", f"no result for test {row['test']}"
    return row, "killed", line


def run(args):
    root = Path(args.root).resolve()
    out = Path(args.out).resolve()
    table = Path(args.table)
    if not table.exists():
        print(f"FAIL mutants: {table} is missing")
        print("0 passed, 1 failed")
        return 1
    # A row marked known is a survivor listed in the README's known issues: it
    # still runs, and must still survive until a test kills it
    rows = [row for row in read_table(table)[0] if row["active"] in ("yes", "known") or args.all]
    if not rows:
        print("FAIL mutants: no active rows in the mutant table")
        print("0 passed, 1 failed")
        return 1
    out.mkdir(parents=True, exist_ok=True)
    env = dict(os.environ, BUILD_JOBS="1")

    # Every test must pass on the unchanged design first
    tests = sorted({row["test"] for row in rows})
    results = [str(Path(args.build) / "test/results" / f"{test}.result") for test in tests]
    subprocess.run(["make", "--no-print-directory", f"-j{args.jobs}", f"B={args.build}"] + results, cwd=root,
                   stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL, env=env)
    baseline = {test: read_result(root / args.build / "test/results" / f"{test}.result") for test in tests}

    outcomes = []
    pending = []
    for row in rows:
        if not baseline[row["test"]].startswith("PASS"):
            outcomes.append((row, "error", f"baseline {row['test']} does not pass"))
        else:
            pending.append(row)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes += list(pool.map(lambda row: run_row(root, out, row, env), pending))

    passed = 0
    failed = 0
    known = 0
    report = []
    for row, outcome, detail in sorted(outcomes, key=lambda item: int(item[0]["id"])):
        report.append(f"{row['id']}\t{row['file']}:{row['line']}\t{row['test']}\t{outcome}\t{detail}")
        if row["active"] == "known" and outcome == "survived":
            known += 1
            print(f"KNOWN mutant {row['id']} ({row['file']}:{row['line']}, {row['test']}): survived, listed")
        elif row["active"] == "known" and outcome == "killed":
            failed += 1
            print(f"FAIL mutant {row['id']}: listed as a survivor but killed by {row['test']}, update the table")
        elif outcome == "killed":
            passed += 1
        else:
            failed += 1
            print(f"FAIL mutant {row['id']} ({row['file']}:{row['line']}, {row['test']}): {outcome}, {detail}")
    (out / "report.tsv").write_text("\n".join(report) + "\n")
    print(f"killed {passed}, not killed {failed}, known survivors {known}, report in {out / 'report.tsv'}")
    if known:
        print(f"{known} known survivors, not counted below")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    commands = parser.add_subparsers(dest="command", required=True)
    draw_command = commands.add_parser("draw")
    draw_command.add_argument("--count", type=int, default=30)
    draw_command.add_argument("--kind", choices=["control", "other"],
                              help="draw only this kind, to replace a row that left the table")
    draw_command.add_argument("--seed", default="boneset-qec", help="seed of the fixed random source")
    draw_command.add_argument("--top-test", default="smoke", help="top-level test for units without their own")
    draw_command.add_argument("--top-map", action="append", default=[], metavar="UNIT=TEST",
                              help="top-level test for one unit, e.g. bsq_regs=registers")
    run_command = commands.add_parser("run")
    run_command.add_argument("--out", default="build/mutants")
    run_command.add_argument("--build", default="build", help="build folder of the unchanged design")
    run_command.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS", "2")))
    run_command.add_argument("--all", action="store_true", help="also run inactive rows")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())

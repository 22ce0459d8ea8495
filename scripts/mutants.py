#!/usr/bin/env python3
"""Draw, prune and run the one-line RTL faults of the mutant table."""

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
OPERATORS = ["invert_condition", "swap_and_or", "eq_neq", "drop_term", "off_by_one", "stuck_at"]
CONDITION = re.compile(r"\bif\s*\(|\?|\bcase[zx]?\s*\(|&&|\|\||==|!=")
ASSIGNMENT = re.compile(r"(<=|(?<![=!<>])=(?!=))")
DECLARATION = re.compile(r"(logic|localparam|parameter|input|output|typedef|genvar|initial|return|for|\.)\b")
TERM = (r"(?:[!~]?(?:\((?:[^()]|\([^()]*\))*\)|[A-Za-z_][\w.]*(?:\[[^\]]*\])*(?:\.[A-Za-z_]\w*)*"
        r"|\d*'[hdbHDB]?[0-9a-fA-F_]+))")


# Operators

def invert_condition(code):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    depth = 1
    end = match.end()
    while end < len(code) and depth:
        depth += {"(": 1, ")": -1}.get(code[end], 0)
        end += 1
    if depth:
        return None
    return code[:match.end()] + "!(" + code[match.end():end - 1] + ")" + code[end - 1:]


def swap_and_or(code):
    for old, new in (("&&", "||"), ("||", "&&")):
        if old in code:
            return code.replace(old, new, 1)
    return None


def eq_neq(code):
    match = re.search(r"(?<![=!<>])(==|!=)(?!=)", code)
    if not match:
        return None
    return code[:match.start()] + {"==": "!=", "!=": "=="}[match.group(1)] + code[match.end():]


def off_by_one(code):
    # Constants of bit selects and casts set widths, not logic
    masked = re.sub(r"\[[^\]]*\]|\([^()]*\)'", lambda match: " " * len(match.group(0)), code)
    match = re.search(r"(\d+)'([dhbDHB])([0-9a-fA-F_]+)|(?<![\w'$.])(\d+)(?![\w'.])", masked)
    if not match:
        return None
    if match.group(4) is not None:
        value = str(int(match.group(4)) + 1)
    else:
        width = int(match.group(1))
        base = {"d": 10, "h": 16, "b": 2}[match.group(2).lower()]
        number = int(match.group(3).replace("_", ""), base)
        number = number + 1 if number + 1 < (1 << width) else number - 1
        value = f"{width}'{match.group(2)}" + {10: str(number), 16: f"{number:X}", 2: f"{number:b}"}[base]
    return code[:match.start()] + value + code[match.end():]


def drop_term(code):
    operator = r"\s(&&|\|\||&|\||\+|\^)\s+"
    follow = r"(?=\s*[);,:?]|\s*$|\s+(?:&&|\|\||&|\||\+|\^))"
    matches = list(re.finditer(operator + TERM + follow, code))
    if not matches:
        return None
    return code[:matches[-1].start()] + code[matches[-1].end():]


def stuck_at(code):
    match = re.match(r"^(\s*(?:assign\s+)?[\w.\[\]:+\- ]+?\s*(?:<=|=)\s*)(.+?)(;\s*)$", code)
    if not match or "==" in match.group(1):
        return None
    value = "'1" if match.group(2).strip() in ("'0", "0", "1'b0") else "'0"
    return match.group(1) + value + match.group(3)


# Table

def read_table(path):
    lines = path.read_text().splitlines()
    comments = [line for line in lines if line.startswith("#")]
    reader = csv.DictReader([line for line in lines if not line.startswith("#")], delimiter="\t",
                            quoting=csv.QUOTE_NONE)
    if reader.fieldnames != COLUMNS:
        sys.exit(f"{path}: header is not {' '.join(COLUMNS)}")
    return list(reader), comments


def write_table(path, rows, comments):
    with path.open("w", newline="") as handle:
        handle.writelines(line + "\n" for line in comments)
        writer = csv.DictWriter(handle, COLUMNS, delimiter="\t", quoting=csv.QUOTE_NONE, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def find_line(lines, row):
    """Line number of the row's old text, on its own line or else the nearest copy."""
    number = int(row["line"])
    if 1 <= number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number
    copies = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
    return min(copies, key=lambda copy: abs(copy - number)) if copies else None


# Draw

def candidate_lines(path):
    """Assignments and conditions of the synthesized logic, outside reset branches and functions."""
    skip = 0
    reset = None
    in_function = False
    for number, raw in enumerate(path.read_text().split("\n"), start=1):
        code = raw.split("//", 1)[0].strip()
        words = re.findall(r"\w+", code)
        if skip:
            skip += bool(re.match(r"`ifn?def\b", code)) - code.startswith("`endif")
            continue
        if re.match(r"`ifndef\s+SYNTHESIS\b", code):
            skip = 1
            continue
        if in_function or re.match(r"function\b", code):
            in_function = not code.startswith("endfunction")
            continue
        if reset is not None:
            reset -= words.count("end")
            reset = None if reset <= 0 else reset + words.count("begin")
            continue
        if re.search(r"\bif\s*\(\s*!\s*rst_ni\s*\)", code):
            reset = words.count("begin") or None
            continue
        if not code or "\t" in raw or code.startswith("`") or DECLARATION.match(code):
            continue
        if re.match(r"(always|begin|end|else\s*$)", code) and not re.match(r"end\s+else\s+if\b", code):
            continue
        if CONDITION.search(code):
            yield number, raw, "control"
        elif ASSIGNMENT.search(code) and not re.search(r"\bunused\w*\s*=", code):
            yield number, raw, "other"


def covering_tests(root):
    """Each RTL file's own unit testbench, else the smallest one that lists it."""
    listings = sorted((len(files), "unit_" + tb.parent.name, files) for tb in root.glob("dv/unit/*/tb.f")
                      for files in [[entry for entry in tb.read_text().split() if entry.startswith("rtl/")]])
    covering = {}
    for _, test, files in reversed(listings):
        covering.update({entry: test for entry in files})
    for _, test, files in listings:
        own = f"rtl/bsq_{test[len('unit_'):]}.sv"
        if own in files:
            covering[own] = test
    return covering


def shuffled(entries, seed):
    """The entries in the order shuf gives with a fixed random source made from the seed."""
    if not entries:
        return []
    source = b"".join(hashlib.sha256(f"{seed}:{block}".encode()).digest() for block in range(32768))
    with tempfile.NamedTemporaryFile() as random_source:
        random_source.write(source)
        random_source.flush()
        return subprocess.run(["shuf", f"--random-source={random_source.name}"], input="\n".join(entries) + "\n",
                              capture_output=True, text=True, check=True).stdout.splitlines()


def draw(args, root, table):
    rows, comments = read_table(table)
    comments.append("# Draw: python3 scripts/mutants.py " + " ".join(sys.argv[1:]))
    taken = {(row["file"], row["old"]) for row in rows}
    covering = covering_tests(root)
    top_map = dict(item.split("=", 1) for item in args.top_map)
    files = [path for path in sorted(root.glob("rtl/bsq_*.sv")) if path.name not in EXCLUDED]
    if args.unit:
        files = [path for path in files if path.stem == args.unit or path.stem.startswith(args.unit + "_")]
    pools = {"control": [], "other": []}
    for path in files:
        relative = str(path.relative_to(root))
        for number, raw, kind in candidate_lines(path):
            if (relative, raw.strip()) not in taken:
                pools[kind].append(f"{relative}:{number}")

    # A line that no operator fits gives way to the next one, and the
    # operator list starts at a place set by the row id to spread them.
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    shares = {args.kind: args.count} if args.kind else {"control": (args.count + 1) // 2, "other": args.count // 2}
    for kind, share in shares.items():
        for entry in shuffled(pools[kind], f"{args.seed}:{kind}"):
            if share == 0:
                break
            relative, number = entry.rsplit(":", 1)
            raw = (root / relative).read_text().split("\n")[int(number) - 1]
            code = raw.split("//", 1)[0].rstrip()
            start = (next_id - 1) % len(OPERATORS)
            for operator in OPERATORS[start:] + OPERATORS[:start]:
                new = globals()[operator](code)
                if new is not None and new.strip() != code.strip():
                    break
            else:
                continue
            unit = Path(relative).stem
            test = covering.get(relative, "top_" + top_map.get(unit, args.top_test))
            rows.append(dict(zip(COLUMNS, [str(next_id), unit, relative, number, kind, operator, raw.strip(),
                                           new.strip(), test, "no"])))
            next_id += 1
            share -= 1
    write_table(table, rows, comments)
    print(f"{len(rows)} rows in {table}")


def prune(args, root, table):
    rows, comments = read_table(table)
    kept = []
    for row in rows:
        path = root / row["file"]
        if path.exists() and find_line(path.read_text().split("\n"), row):
            kept.append(row)
        else:
            comments.append(f"# Row {row['id']} left the table because its line is gone.")
            print(f"row {row['id']} dropped: {row['file']}:{row['line']} no longer holds its old text")
    write_table(table, kept, comments)


# Run

def run_row(root, out, row):
    tree = out / f"m{int(row['id']):03d}"
    if tree.exists():
        shutil.rmtree(tree)
    shutil.copytree(root, tree, ignore=lambda folder, names: [
        name for name in names if name in (".git", "__pycache__") or (folder == str(root) and name.startswith("build"))])
    path = tree / row["file"]
    lines = path.read_text().split("\n") if path.exists() else []
    number = find_line(lines, row)
    if number is None:
        return row, "error", "line is gone"
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    path.write_text("\n".join(lines))

    result = Path("build/test/results") / f"{row['test']}.result"
    subprocess.run(["make", "--no-print-directory", "-C", str(tree), "B=build", str(result)],
                   stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    line = read_result(tree / result)

    # Only a failing test is a kill, never a build error or a wall-clock time-out
    if line.startswith("PASS"):
        return row, "survived", "test passed with the fault"
    for text, reason in (("model build failed", "does not build"), ("time-out", "wall-clock time-out"),
                         ("missing result", f"no result for test {row['test']}")):
        if text in line:
            return row, "error", reason
    return row, "killed", line


def read_result(path):
    text = path.read_text().strip() if path.exists() else "FAIL missing result"
    return text.splitlines()[0] if text else "FAIL empty result"


def run(args, root, table):
    out = Path(args.out).resolve()
    if not table.exists():
        print(f"FAIL mutants: {table} is missing\n0 passed, 1 failed")
        return 1
    # A known row is a survivor listed in the README: it runs and must still survive
    rows = [row for row in read_table(table)[0] if row["active"] in ("yes", "known") or args.all]
    if not rows:
        print("FAIL mutants: no active rows in the mutant table\n0 passed, 1 failed")
        return 1
    out.mkdir(parents=True, exist_ok=True)
    os.environ["BUILD_JOBS"] = "1"

    # Every copy compiles through the same cache, so a fault recompiles
    # only the model code it changes
    os.environ.setdefault("CCACHE_DIR", str(root / args.build / "ccache"))

    # Every test must pass on the unchanged design first
    tests = sorted({row["test"] for row in rows})
    results = {test: Path(args.build) / "test/results" / f"{test}.result" for test in tests}
    subprocess.run(["make", "--no-print-directory", f"-j{args.jobs}", f"B={args.build}"] +
                   [str(path) for path in results.values()], cwd=root,
                   stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    pending = [row for row in rows if read_result(root / results[row["test"]]).startswith("PASS")]
    outcomes = [(row, "error", f"baseline {row['test']} does not pass") for row in rows if row not in pending]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes += pool.map(lambda row: run_row(root, out, row), pending)

    counts = {"passed": 0, "failed": 0, "known": 0}
    report = []
    for row, outcome, detail in sorted(outcomes, key=lambda item: int(item[0]["id"])):
        report.append(f"{row['id']}\t{row['file']}:{row['line']}\t{row['test']}\t{outcome}\t{detail}")
        where = f"({row['file']}:{row['line']}, {row['test']})"
        if row["active"] == "known" and outcome == "survived":
            counts["known"] += 1
            print(f"KNOWN mutant {row['id']} {where}: survived, listed")
        elif row["active"] == "known" and outcome == "killed":
            counts["failed"] += 1
            print(f"FAIL mutant {row['id']}: listed as a survivor but killed by {row['test']}, update the table")
        elif outcome == "killed":
            counts["passed"] += 1
        else:
            counts["failed"] += 1
            print(f"FAIL mutant {row['id']} {where}: {outcome}, {detail}")
    (out / "report.tsv").write_text("\n".join(report) + "\n")
    print(f"killed {counts['passed']}, not killed {counts['failed']}, known survivors {counts['known']}, "
          f"report in {out / 'report.tsv'}")
    if counts["known"]:
        print(f"{counts['known']} known survivors, not counted below")
    print(f"{counts['passed']} passed, {counts['failed']} failed")
    return 0 if counts["failed"] == 0 else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    commands = parser.add_subparsers(dest="command", required=True)
    draw_command = commands.add_parser("draw", help="add rows drawn with shuf")
    draw_command.add_argument("--count", type=int, default=30)
    draw_command.add_argument("--unit", help="draw only from this unit's files, e.g. bsq_peeler")
    draw_command.add_argument("--kind", choices=["control", "other"], help="draw only this kind")
    draw_command.add_argument("--seed", default="boneset-qec", help="seed of the fixed random source")
    draw_command.add_argument("--top-test", default="smoke", help="top-level test for units without their own")
    draw_command.add_argument("--top-map", action="append", default=[], metavar="UNIT=TEST",
                              help="top-level test for one unit, e.g. bsq_regs=registers")
    commands.add_parser("prune", help="drop rows whose old text is no longer in their file")
    run_command = commands.add_parser("run", help="run the active rows")
    run_command.add_argument("--out", default="build/mutants")
    run_command.add_argument("--build", default="build", help="build folder of the unchanged design")
    run_command.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS", "2")))
    run_command.add_argument("--all", action="store_true", help="also run inactive rows")
    args = parser.parse_args()
    root = Path(args.root).resolve()
    table = Path(args.table)
    return {"draw": draw, "prune": prune, "run": run}[args.command](args, root, table) or 0


if __name__ == "__main__":
    sys.exit(main())

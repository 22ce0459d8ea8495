#!/usr/bin/env python3
"""Judge a run of a test on the known-failure list against the lines its entry pins."""

import argparse
import re
import sys
from pathlib import Path

LIST = Path("dv/tests/known_failures.list")
TESTS = Path("dv/tests/tests.list")
UNITS = Path("dv/unit")

# Lines that report an error, a failing verdict or a simulator message
ALARM = re.compile(r"ERROR|FAIL|WATCHDOG|%Error|%Fatal|%Warning|Assertion failed")

# The cycle stamp of the testbench and the line number in a simulator
# message are dropped, so a pin survives an unrelated edit of the testbench
STAMP = re.compile(r"^\[\d+\]\s*|^\d+\s+(?=PROTOCOL ERROR)")
LOCATION = re.compile(r"^(%(?:Error|Fatal|Warning)(?:-\w+)?: \S+?):\d+:")

# Exit codes of a test that reached its own verdict: 0 or 1, or the abort
# that follows $fatal and $stop in a Verilator model
VERDICT_EXITS = (0, 1, 134)
TIMEOUT_EXIT = 124

ELLIPSIS = " ..."
LONG_LINE = 120


def normal(line):
    line = STAMP.sub("", line.strip())
    line = LOCATION.sub(r"\1:", line)
    return " ".join(line.split())


def read_list(path=LIST):
    """Entries by name as (reason, pins, line number), and the problems of the list."""
    entries = {}
    problems = []
    current = None
    if not path.is_file():
        return entries, [f"{path} is missing"]
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        if text[0] in " \t":
            if current is None:
                problems.append(f"{path} line {number}: pinned line before the first entry")
            else:
                entries[current][1].append(text.strip())
            continue
        match = re.fullmatch(r"(\w+)\s+#\s*(\S.*)", text)
        if not match:
            problems.append(f"{path} line {number}: an entry reads 'name # reason'")
            current = None
            continue
        current = match.group(1)
        if current in entries:
            problems.append(f"{path} line {number}: {current} is listed twice")
        entries[current] = (match.group(2).strip(), [], number)
    for name, (_, pins, number) in entries.items():
        if not pins:
            problems.append(f"{path} line {number}: {name} pins no line of its failure")
    return entries, problems


def matches(pin, line):
    if pin.endswith(ELLIPSIS):
        return line.startswith(normal(pin[:-len(ELLIPSIS)]))
    return line == normal(pin)


def judge(name, log, code):
    """Result line of a listed test."""
    entries, _ = read_list()
    reason, pins, _ = entries[name]
    listed = "listed as a known failure, but"
    if not pins:
        return f"FAIL {name}: {listed} its entry pins no line of the failure"

    if code == TIMEOUT_EXIT:
        return f"FAIL {name}: {listed} hit the wall-clock time-out"
    if code not in VERDICT_EXITS:
        return f"FAIL {name}: {listed} exit {code} (see {log})"
    if not log.is_file():
        return f"FAIL {name}: {listed} left no log"
    lines = [normal(line) for line in log.read_text(errors="replace").splitlines()]
    if code == 0 and "TEST PASSED" in lines and not any("TEST FAILED" in line for line in lines):
        return f"FAIL {name}: passed but is listed in {LIST}"

    # Every alarm line of the log takes one pin of its own, and every pin
    # needs its line, so an extra error or a missing one both fail
    alarms = [line for line in lines if ALARM.search(line)]
    alarm_pins = [pin for pin in pins if ALARM.search(pin)]
    other_pins = [pin for pin in pins if not ALARM.search(pin)]
    unused = sorted(alarm_pins, key=lambda pin: pin.endswith(ELLIPSIS))
    unexpected = []
    for line in alarms:
        pin = next((pin for pin in unused if matches(pin, line)), None)
        if pin is None:
            unexpected.append(line)
        else:
            unused.remove(pin)
    missing = unused + [pin for pin in other_pins if not any(matches(pin, line) for line in lines)]

    if unexpected:
        more = f" and {len(unexpected) - 1} more" if len(unexpected) > 1 else ""
        return f"FAIL {name}: {listed} printed '{unexpected[0][:200]}'{more} (see {log})"
    if missing:
        more = f" and {len(missing) - 1} more" if len(missing) > 1 else ""
        return f"FAIL {name}: {listed} did not print '{missing[0][:200]}'{more} (see {log})"
    return f"KNOWN {name}: {reason}"


def check():
    """The list reads, and every entry names a test that exists."""
    entries, problems = read_list()
    names = set()
    if TESTS.is_file():
        for text in TESTS.read_text().splitlines():
            fields = text.split("#", 1)[0].split()
            if fields:
                names.add("top_" + fields[0])
    names |= {"unit_" + tb.parent.name for tb in UNITS.glob("*/tb.f")}
    for name, (_, _, number) in entries.items():
        if name not in names:
            problems.append(f"{LIST} line {number}: no test {name}")
    for problem in problems:
        print(f"FAIL {problem}")
    if not problems:
        print(f"PASS {len(entries)} known failures, each with its pinned lines")
    return 1 if problems else 0


def pins(log):
    """Lines a new entry would pin for a failing log, long ones cut short."""
    for line in log.read_text(errors="replace").splitlines():
        line = normal(line)
        if ALARM.search(line) or line.startswith("errors: "):
            if len(line) > LONG_LINE:
                line = line[:LONG_LINE].rsplit(" ", 1)[0] + ELLIPSIS
            print(f"    {line}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    listed = commands.add_parser("listed", help="exit 0 when NAME is on the list")
    listed.add_argument("name")
    run = commands.add_parser("judge", help="print the result line of a listed test")
    run.add_argument("name")
    run.add_argument("log", type=Path)
    run.add_argument("code", type=int)
    commands.add_parser("check", help="check the list against the tests")
    draft = commands.add_parser("pins", help="print the lines a failing log would pin")
    draft.add_argument("log", type=Path)
    args = parser.parse_args()

    if args.command == "listed":
        entries, _ = read_list()
        sys.exit(0 if args.name in entries else 1)
    if args.command == "judge":
        print(judge(args.name, args.log, args.code))
    elif args.command == "check":
        sys.exit(check())
    else:
        pins(args.log)


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Print cells, area, slack per corner, DRC count and power of the routed block."""

import argparse
import json
import re
import sys
from pathlib import Path

CELL_LIMIT = 40000

# Instance classes of the flow's final metrics. Physical-only cells are left
# out of the cell count, and macros are counted apart.
COUNTED = {"clock_buffer", "clock_inverter", "timing_repair_buffer", "buffer", "inverter",
           "sequential_cell", "multi_input_combinational_cell", "tie_cell", "antenna_cell",
           "timing_repair_inverter", "hold_buffer"}
PHYSICAL = {"fill_cell", "tap_cell", "endcap_cell", "decap_cell", "welltap_cell"}
MACRO = {"macro", "block"}

# Setup and hold are both judged at the slow and the fast corner
CORNER_CHECKS = (("max", "WC"), ("min", "WC"), ("max", "BC"), ("min", "BC"))


def fail(message):
    print(f"FAIL pnr report: {message}")
    sys.exit(1)


def metrics(path):
    if not path.is_file():
        fail(f"{path} is missing")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        fail(f"{path}: {error}")


def metric(data, key, path):
    if key not in data:
        fail(f"{path} has no {key}")
    return data[key]


def corner_slacks(path):
    """Worst slack per (delay, corner) from the per-corner timing report."""
    if not path.is_file():
        fail(f"{path} is missing")
    slacks = {}
    section = None
    for line in path.read_text().splitlines():
        text = line.strip()
        header = re.fullmatch(r"== (max|min) slack at (\w+)", text)
        if header:
            section = (header.group(1), header.group(2))
            continue
        if text.startswith("== "):
            section = None
            continue
        if section is None or not text or text.startswith("Group") or set(text) == {"-"}:
            continue
        row = re.fullmatch(r"(\S+)\s+(-?\d+(\.\d+)?)", text)
        if not row:
            fail(f"{path}: unparsed line '{text}'")
        slacks[section] = min(slacks.get(section, float("inf")), float(row.group(2)))
    lines = [line.strip() for line in path.read_text().splitlines() if line.strip()]
    if not lines or lines[-1] != "== end":
        fail(f"{path} is cut short")
    return slacks


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("logs", type=Path, help="the flow's log folder of the design")
    parser.add_argument("reports", type=Path, help="the flow's report folder of the design")
    args = parser.parse_args()

    final_path = args.logs / "6_report.json"
    route_path = args.logs / "5_2_route.json"
    final = metrics(final_path)
    route = metrics(route_path)

    classes = {}
    for key, value in final.items():
        match = re.fullmatch(r"finish__design__instance__count__class:(\w+)", key)
        if match:
            classes[match.group(1)] = int(value)
    if not classes:
        fail(f"{final_path} has no instance classes")
    unknown = sorted(set(classes) - COUNTED - PHYSICAL - MACRO)
    if unknown:
        fail(f"{final_path}: unknown instance classes {', '.join(unknown)}")
    cells = sum(count for name, count in classes.items() if name in COUNTED)

    macros = int(metric(final, "finish__design__instance__count__macros", final_path))
    core = float(metric(final, "finish__design__core__area", final_path))
    die = float(metric(final, "finish__design__die__area", final_path))
    power = float(metric(final, "finish__power__total", final_path))
    drc = int(metric(route, "detailedroute__route__drc_errors", route_path))
    antenna = int(metric(route, "detailedroute__antenna__violating__nets", route_path))

    slacks = corner_slacks(args.reports / "bsq_corners.txt")
    for section in CORNER_CHECKS:
        if section not in slacks:
            fail(f"no {section[0]} slack at corner {section[1]}")

    print("Standard cells of the routed block (tap, fill and decap cells left out)")
    for name in sorted(classes):
        if name in COUNTED:
            print(f"  {name:34} {classes[name]:8,}")
    print(f"  {'total':34} {cells:8,}   limit {CELL_LIMIT:,}")
    for name in sorted(classes):
        if name in PHYSICAL:
            print(f"  {name + ' (not counted)':34} {classes[name]:8,}")
    print(f"{'Macros':37}{macros:8,}")
    print(f"{'Core area':37}{core:10.1f} um2 (die {die:.1f} um2)")
    for (delay, corner), slack in sorted(slacks.items()):
        kind = "Setup" if delay == "max" else "Hold"
        print(f"{kind + ' slack at ' + corner:37}{slack:10.1f} ps")
    print(f"{'Router DRC violations':37}{drc:8,}")
    print(f"{'Antenna violating nets':37}{antenna:8,}")
    print(f"{'Power':37}{power * 1000:10.2f} mW")

    misses = []
    if cells >= CELL_LIMIT:
        misses.append(f"{cells:,} cells, limit {CELL_LIMIT:,}")
    for delay, corner in CORNER_CHECKS:
        slack = slacks[(delay, corner)]
        if slack < 0:
            kind = "setup" if delay == "max" else "hold"
            misses.append(f"{kind} slack {slack:.1f} ps at {corner}")
    if drc:
        misses.append(f"{drc} DRC violations")
    if misses:
        print("MISS " + "; ".join(misses))
        sys.exit(1)
    print("PASS cells, slack and DRC")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Judge the routed layouts of make pnr and sum them up."""

import argparse
import json
import re
import sys
from pathlib import Path

CELL_LIMIT = 40000
FLOW_PATH = Path("asap7/boneset_qec/base")

# Instance classes of the flow's final metrics. Physical-only cells are left
# out of the cell count, and macros are counted apart.
COUNTED = {"clock_buffer", "clock_inverter", "timing_repair_buffer", "buffer", "inverter",
           "sequential_cell", "multi_input_combinational_cell", "tie_cell", "antenna_cell",
           "timing_repair_inverter", "hold_buffer"}
PHYSICAL = {"fill_cell", "tap_cell", "endcap_cell", "decap_cell", "welltap_cell"}
MACRO = {"macro", "block"}

# Setup and hold are both judged at the slow and the fast corner
CORNER_CHECKS = (("max", "WC"), ("min", "WC"), ("max", "BC"), ("min", "BC"))


class ReportError(Exception):
    pass


def metrics(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from error


def metric(data, key, path):
    if key not in data:
        raise ReportError(f"{path} has no {key}")
    return data[key]


def timing_report(path):
    """Worst slack per (delay, corner) and the routed-net count of the unit."""
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    text = path.read_text()
    lines = [line.strip() for line in text.splitlines() if line.strip()]
    if not lines or lines[-1] != "== end":
        raise ReportError(f"{path} is cut short")
    slacks = {}
    nets = None
    unrouted = []
    section = None
    for line in text.splitlines():
        text = line.strip()
        header = re.fullmatch(r"== (max|min) slack at (\w+)", text)
        if header:
            section = (header.group(1), header.group(2))
            continue
        if text == "== routed nets":
            section = "nets"
            continue
        if text.startswith("== "):
            section = None
            continue
        if section is None or not text:
            continue
        if section == "nets":
            row = re.fullmatch(r"signal nets (\d+) routed of (\d+)", text)
            if row:
                nets = (int(row.group(1)), int(row.group(2)))
            elif text.startswith("unrouted "):
                unrouted.append(text.split()[1])
            else:
                raise ReportError(f"{path}: unparsed line '{text}'")
            continue
        if text.startswith("Group") or set(text) == {"-"}:
            continue
        row = re.fullmatch(r"(\S+)\s+(-?\d+(\.\d+)?)", text)
        if not row:
            raise ReportError(f"{path}: unparsed line '{text}'")
        slacks[section] = min(slacks.get(section, float("inf")), float(row.group(2)))
    for delay, corner in CORNER_CHECKS:
        if (delay, corner) not in slacks:
            raise ReportError(f"{path}: no {delay} slack at corner {corner}")
    if nets is None:
        raise ReportError(f"{path}: no routed-net count")
    return slacks, nets, unrouted


def unit_figures(name, work):
    logs = work / "logs" / FLOW_PATH
    final_path = logs / "6_report.json"
    route_path = logs / "5_2_route.json"
    final = metrics(final_path)
    route = metrics(route_path)

    classes = {}
    for key, value in final.items():
        match = re.fullmatch(r"finish__design__instance__count__class:(\w+)", key)
        if match:
            classes[match.group(1)] = int(value)
    if not classes:
        raise ReportError(f"{final_path} has no instance classes")
    unknown = sorted(set(classes) - COUNTED - PHYSICAL - MACRO)
    if unknown:
        raise ReportError(f"{final_path}: unknown instance classes {', '.join(unknown)}")

    slacks, nets, unrouted = timing_report(work / "reports" / FLOW_PATH / "bsq_corners.txt")
    return {
        "unit": name,
        "classes": classes,
        "cells": sum(count for kind, count in classes.items() if kind in COUNTED),
        "flops": classes.get("sequential_cell", 0),
        "repair_buffers": classes.get("timing_repair_buffer", 0) + classes.get("hold_buffer", 0),
        "macros": int(metric(final, "finish__design__instance__count__macros", final_path)),
        "core_area": float(metric(final, "finish__design__core__area", final_path)),
        "die_area": float(metric(final, "finish__design__die__area", final_path)),
        "power_mw": float(metric(final, "finish__power__total", final_path)) * 1000,
        "drc": int(metric(route, "detailedroute__route__drc_errors", route_path)),
        "antenna": int(metric(route, "detailedroute__antenna__violating__nets", route_path)),
        "slack": {f"{delay} {corner}": slack for (delay, corner), slack in slacks.items()},
        "nets_routed": nets[0],
        "nets": nets[1],
        "unrouted": unrouted,
    }


def misses(figures, whole):
    found = []
    if whole and figures["cells"] >= CELL_LIMIT:
        found.append(f"{figures['cells']:,} cells, limit {CELL_LIMIT:,}")
    for delay, corner in CORNER_CHECKS:
        slack = figures["slack"][f"{delay} {corner}"]
        if slack < 0:
            kind = "setup" if delay == "max" else "hold"
            found.append(f"{kind} slack {slack:.1f} ps at {corner}")
    if figures["nets_routed"] != figures["nets"]:
        found.append(f"{figures['nets'] - figures['nets_routed']} of {figures['nets']} nets "
                     f"not routed ({', '.join(figures['unrouted'])})")
    if figures["drc"]:
        found.append(f"{figures['drc']} DRC violations")
    return found


def print_unit(figures):
    classes = figures["classes"]
    print(f"Layout of {figures['unit']}")
    print("Standard cells (tap, fill and decap cells left out)")
    for kind in sorted(classes):
        if kind in COUNTED:
            print(f"  {kind:34} {classes[kind]:8,}")
    print(f"  {'total':34} {figures['cells']:8,}")
    for kind in sorted(classes):
        if kind in PHYSICAL:
            print(f"  {kind + ' (not counted)':34} {classes[kind]:8,}")
    print(f"{'Macros':37}{figures['macros']:8,}")
    print(f"{'Core area':37}{figures['core_area']:10.1f} um2 (die {figures['die_area']:.1f} um2)")
    for delay, corner in CORNER_CHECKS:
        kind = "Setup" if delay == "max" else "Hold"
        print(f"{kind + ' slack at ' + corner:37}{figures['slack'][f'{delay} {corner}']:10.1f} ps")
    print(f"{'Signal nets routed':37}{figures['nets_routed']:8,} of {figures['nets']:,}")
    print(f"{'Router DRC violations':37}{figures['drc']:8,}")
    print(f"{'Antenna violating nets':37}{figures['antenna']:8,}")
    print(f"{'Power':37}{figures['power_mw']:10.2f} mW")


def run_unit(args):
    try:
        figures = unit_figures(args.name, args.work)
    except ReportError as error:
        print(f"FAIL {args.name}: {error}")
        return 1
    print_unit(figures)
    found = misses(figures, args.whole)
    figures["result"] = f"MISS {'; '.join(found)}" if found else "PASS"
    args.out.write_text(json.dumps(figures, indent=1) + "\n")
    print(f"{figures['result']}")
    return 1 if found else 0


def run_summary(args):
    failed = []
    rows = []
    for name in args.units:
        path = args.pnr / name / "figures.json"
        if not path.is_file():
            result_path = args.pnr / name / "result.txt"
            reason = result_path.read_text().strip() if result_path.is_file() else "no result"
            rows.append((name, None, reason or "no result"))
            failed.append(name)
            continue
        figures = json.loads(path.read_text())
        rows.append((name, figures, figures["result"]))
        if figures["result"] != "PASS":
            failed.append(name)

    print(f"{'unit':22} {'cells':>7} {'flops':>6} {'repair buf':>10} {'area um2':>9} "
          f"{'setup WC':>9} {'hold WC':>8} {'setup BC':>9} {'hold BC':>8} {'DRC':>4}  result")
    total = 0
    for name, figures, result in rows:
        if figures is None:
            print(f"{name:22} {'':>7} {'':>6} {'':>10} {'':>9} {'':>9} {'':>8} {'':>9} {'':>8} "
                  f"{'':>4}  {result}")
            continue
        total += figures["cells"]
        slack = figures["slack"]
        print(f"{name:22} {figures['cells']:7,} {figures['flops']:6,} {figures['repair_buffers']:10,} "
              f"{figures['core_area']:9.0f} {slack['max WC']:9.1f} {slack['min WC']:8.1f} "
              f"{slack['max BC']:9.1f} {slack['min BC']:8.1f} {figures['drc']:4}  {result}")
    print(f"{'total':22} {total:7,}   (the units laid out one by one; the block's limit of "
          f"{CELL_LIMIT:,} cells is judged by make synth)")

    for path in args.checks:
        line = path.read_text().strip().splitlines()[0] if path.is_file() else ""
        print(f"{path.parent.name}: {line or 'no result'}")
        if line != "PASS":
            failed.append(path.parent.name)

    if failed:
        print(f"FAIL {', '.join(failed)}")
        return 1
    print(f"PASS every unit routed with no DRC violation and no negative slack, "
          f"{', '.join(path.parent.name for path in args.checks) or 'no other check'} passed")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    unit = commands.add_parser("unit", help="judge one routed layout")
    unit.add_argument("name")
    unit.add_argument("work", type=Path, help="the flow's work folder of the layout")
    unit.add_argument("out", type=Path, help="JSON file for the figures")
    unit.add_argument("--whole", action="store_true", help="the layout is the whole block")
    summary = commands.add_parser("summary", help="sum up the layouts of make pnr")
    summary.add_argument("pnr", type=Path, help="folder holding one folder per unit")
    summary.add_argument("units", nargs="+")
    summary.add_argument("--checks", nargs="*", type=Path, default=[],
                         help="result files of other checks, each PASS on its first line")
    args = parser.parse_args()
    sys.exit(run_unit(args) if args.command == "unit" else run_summary(args))


if __name__ == "__main__":
    main()

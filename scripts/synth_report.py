#!/usr/bin/env python3
"""Print cells per unit, SRAM macros and setup slack from the synthesis reports."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

MACRO = re.compile(r"fake\w*_(\d+)x(\d+)$")
SUMMARY = re.compile(r"(\S+) \([^)]*\)\s+(\S+) \([^)]*\)\s+(-?[\d.]+)")
FLOP = re.compile(r"(ASYNC_)?DFF|SDF|DHL|DLL")
STAT_IGNORED = re.compile(r"(\d+|-)\s+(\S+\s+)?-\s+(wires|wire bits|public wires|public wire bits|ports|port bits|"
                          r"memories|memory bits|processes)$|[+|]|Chip area|of which used|Found gzip magic|"
                          r"\d+\.\s+Printing statistics\.$")


def fail(message):
    print(f"FAIL synth report: {message}")
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"{path} is missing")
    return path.read_text().splitlines()


def read_stat(path):
    """Local cell counts, submodule counts and the hierarchy total of a hierarchical Yosys stat."""
    cells = defaultdict(lambda: defaultdict(int))
    children = defaultdict(dict)
    module = None
    section = None
    total = None
    for line in read(path):
        text = line.strip()
        header = re.fullmatch(r"=== (.+) ===", text)
        if header:
            module = header.group(1)
            section = "hierarchy" if module == "design hierarchy" else None
            continue
        if not text or STAT_IGNORED.match(text):
            continue
        if module is None:
            fail(f"{path}: line before the first module: {text}")
        if module == "design hierarchy":
            # The first count is the whole design, below that only details
            match = re.fullmatch(r"(\d+)\s+[\d.]+(?:E[+-]\d+)?\s+(\S+)", text)
            if total is None:
                if not match:
                    fail(f"{path}: unparsed hierarchy line: {text}")
                total = (match.group(2), int(match.group(1)))
            continue
        match = re.fullmatch(r"(\d+)\s+(\S+)\s+(cells|submodules)", text) or \
            re.fullmatch(r"(\d+)\s+-\s+(submodules)", text)
        if match:
            section = match.groups()[-1]
            continue
        match = re.fullmatch(r"(\d+)\s+(?:[\d.]+(?:E[+-]\d+)?|-)\s+(\S+)", text)
        if not match or section not in ("cells", "submodules"):
            fail(f"{path}: unparsed line in {module}: {text}")
        if section == "cells":
            cells[module][match.group(2)] += int(match.group(1))
        else:
            children[module][match.group(2)] = int(match.group(1))
    # A design of one module has no hierarchy section
    if total is None and len(cells) == 1 and not children:
        module, counts = next(iter(cells.items()))
        total = (module, sum(counts.values()))
    if total is None:
        fail(f"{path}: no design hierarchy section")
    return cells, children, total


def read_budget(path):
    units = []
    limits = {}
    for line in read(path):
        if line.startswith("#") or not line.strip() or line.startswith("unit\t"):
            continue
        fields = line.split("\t")
        if len(fields) != 4 or not fields[1].isdigit() or not (fields[2].isdigit() or not fields[2]):
            fail(f"{path}: unparsed line: {line}")
        if fields[3].strip():
            units.append((fields[0], (int(fields[1]), int(fields[2])), fields[3].split()))
        else:
            limits[fields[0]] = int(fields[1])
    if set(limits) != {"total cells", "SRAM kbit"}:
        fail(f"{path}: needs the limit rows 'total cells' and 'SRAM kbit'")
    return units, limits


def read_timing(path):
    """Worst slack, the ten worst paths, the failing endpoints and the worst path of each port."""
    sections = defaultdict(list)
    name = None
    for line in read(path):
        if line.startswith("== "):
            name = line[3:].strip()
            sections[name]
        elif name:
            sections[name].append(line)
    for name in ("worst setup slack", "ten worst paths", "failing endpoints", "worst path", "input ports",
                 "output ports", "port to port paths", "end"):
        if name not in sections:
            fail(f"{path}: no '{name}' section")

    match = re.fullmatch(r"worst slack max (-?[\d.]+)", " ".join(sections["worst setup slack"]).strip())
    if not match:
        fail(f"{path}: unparsed worst slack: {sections['worst setup slack']}")
    worst = float(match.group(1))

    def summary_lines(lines):
        found = []
        for line in lines:
            if not line.strip() or line.startswith(("Startpoint", "---")) or line.strip() == "No paths found.":
                continue
            match = SUMMARY.fullmatch(line.strip())
            if not match:
                fail(f"{path}: unparsed path line: {line}")
            found.append((match.group(1), match.group(2), float(match.group(3))))
        return found

    paths = summary_lines(sections["ten worst paths"])
    if not paths:
        fail(f"{path}: no paths reported")

    endpoints = []
    for line in sections["failing endpoints"]:
        if not line.strip() or line.strip() == "No paths found." or \
                re.match(r"(Endpoint|\s+Time|\s+Required|---|max_delay/setup group)", line):
            continue
        match = re.fullmatch(r"(\S+) \([^)]*\)\s+-?[\d.]+\s+-?[\d.]+\s+(-?[\d.]+) \((VIOLATED|MET)\)", line.strip())
        if not match:
            fail(f"{path}: unparsed endpoint line: {line}")
        endpoints.append((match.group(1), float(match.group(2))))

    # One worst path per bus, or none when the bus has no timed path
    ports = {}
    for kind in ("input ports", "output ports"):
        bus = None
        lines = defaultdict(list)
        for line in sections[kind]:
            header = re.fullmatch(r"port (\S+)", line.strip())
            if header:
                bus = header.group(1)
                lines[bus]
            elif line.strip() == "No paths found.":
                continue
            elif bus is not None:
                lines[bus].append(line)
            elif line.strip():
                fail(f"{path}: line before the first port of '{kind}': {line}")
        if not lines:
            fail(f"{path}: no ports in '{kind}'")
        for bus, text in lines.items():
            found = summary_lines(text)
            if len(found) > 1:
                fail(f"{path}: more than one path for port {bus}")
            ports[(kind.split()[0], bus)] = found[0] if found else None
    port_to_port = summary_lines(sections["port to port paths"])
    return worst, paths[:10], endpoints, ports, port_to_port


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("reports", type=Path, help="reports folder of the flow")
    parser.add_argument("--budget", type=Path, help="unit budgets; without it only the total is printed")
    parser.add_argument("--require-all", action="store_true", help="fail when a unit of the budget is absent")
    args = parser.parse_args()

    cells, children, (top, hierarchy_total) = read_stat(args.reports / "synth_stat.txt")
    units, limits = read_budget(args.budget) if args.budget else ([], {})
    worst, paths, endpoints, ports, port_to_port = read_timing(args.reports / "synth_timing.txt")
    check = read(args.reports / "synth_check.txt")
    if not any(re.search(r"Found and reported 0 problems", line) for line in check):
        fail("synth_check.txt does not report 0 problems")

    # Roll every module up into the unit of its nearest listed ancestor
    unit_of = {module: name for name, _, modules in units for module in modules}
    label = "top level" if units else top
    unit_cells = defaultdict(int)
    unit_flops = defaultdict(int)
    instance_unit = {}
    macros = defaultdict(int)

    def walk(module, path, unit, count):
        unit = unit_of.get(module.split("$")[0], unit)
        instance_unit[path] = unit
        for cell, number in cells[module].items():
            if MACRO.match(cell):
                macros[(cell, unit)] += number * count
            else:
                unit_cells[unit] += number * count
                if FLOP.match(cell):
                    unit_flops[unit] += number * count
        for child, number in children[module].items():
            if child not in cells and child not in children:
                fail(f"submodule {child} of {module} has no section")
            walk(child, child.split("$", 1)[-1].split(".", 1)[-1], unit, count * number)

    if top not in cells and top not in children:
        fail(f"top {top} has no section")
    walk(top, "", label, 1)
    total_cells = sum(unit_cells.values())
    if total_cells + sum(macros.values()) != hierarchy_total:
        fail(f"units add up to {total_cells} cells and {sum(macros.values())} macros, "
             f"the hierarchy to {hierarchy_total}")

    # Failing endpoints per unit, by the instance path they sit under
    unit_slack = {}
    unit_failing = defaultdict(int)
    for endpoint, slack in endpoints:
        parts = endpoint.split("/")[:-1]
        unit = label
        for depth in range(len(parts), 0, -1):
            if ".".join(parts[:depth]) in instance_unit:
                unit = instance_unit[".".join(parts[:depth])]
                break
        unit_slack[unit] = min(slack, unit_slack.get(unit, slack))
        unit_failing[unit] += 1

    # Cells
    print(f"Cells of {top}: ASAP7 standard cells after synthesis, SRAM macros apart")
    print(f"{'Unit':50} {'Cells':>8} {'Budget':>8} {'Flops':>7} {'Budget':>7} {'Slack ps':>9} {'Failing':>8}")
    rows = [(name, budget) for name, budget, _ in units] + [(label, (None, None))]
    for name, (budget, flop_budget) in rows:
        present = name in unit_cells or name == label
        if not present and args.require_all:
            fail(f"unit '{name}' of the budget is not in the design")
        slack = f"{unit_slack[name]:.1f}" if name in unit_slack else ">= 0"
        cells_text = f"{unit_cells[name]:,}" if present else "absent"
        flops_text = f"{unit_flops[name]:,}" if present else "absent"
        budget_text = f"{budget:,}" if budget is not None else "-"
        flop_budget_text = f"{flop_budget:,}" if flop_budget is not None else "-"
        print(f"{name:50} {cells_text:>8} {budget_text:>8} {flops_text:>7} {flop_budget_text:>7} "
              f"{slack:>9} {unit_failing[name]:>8}")
    limit = f"{limits['total cells']:,}" if limits else "-"
    flop_total = sum(unit_flops.values())
    flop_limit = sum(flops for _, (_, flops), _ in units) if units else None
    flop_limit_text = f"{flop_limit:,}" if flop_limit else "-"
    print(f"{'total':50} {total_cells:>8,} {limit:>8} {flop_total:>7,} {flop_limit_text:>7} "
          f"{worst:>9.1f} {len(endpoints):>8}")

    # SRAM
    print()
    print("SRAM macros")
    print(f"{'Macro':24} {'Count':>6} {'kbit':>6}  Unit")
    kbit = 0.0
    for (cell, unit), number in sorted(macros.items()):
        depth, width = map(int, MACRO.match(cell).groups())
        kbit += number * depth * width / 1024
        print(f"{cell:24} {number:>6} {number * depth * width / 1024:>6g}  {unit}")
    limit = f", limit {limits['SRAM kbit']} kbit" if limits else ""
    print(f"{'total':24} {sum(macros.values()):>6} {kbit:>6g}{limit}")

    # Timing
    print()
    print(f"Worst setup slack at the slow corner, 600 MHz, before placement: {worst:.1f} ps")
    print(f"{'Slack ps':>9}  Startpoint -> Endpoint")
    for start, end, slack in paths:
        print(f"{slack:>9.1f}  {start} -> {end}")

    # Ports
    print()
    print("Worst path of each port, with the input and output delays and the driving cell of the SDC")
    print(f"{'Slack ps':>9}  {'Port':24} Startpoint -> Endpoint")
    for (kind, bus), found in sorted(ports.items()):
        if found:
            start, end, slack = found
            print(f"{slack:>9.1f}  {bus + ' (' + kind + ')':24} {start} -> {end}")
        else:
            print(f"{'-':>9}  {bus + ' (' + kind + ')':24} no timed path")
    if port_to_port:
        start, end, slack = port_to_port[0]
        print(f"Worst path from an input to an output: {slack:.1f} ps, {start} -> {end}")


if __name__ == "__main__":
    main()

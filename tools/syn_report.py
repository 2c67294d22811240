#!/usr/bin/env python3
# ============================================================================
# syn_report.py : timing, cells and area from a gatesyn log
# ============================================================================
"""Print the worst slack, the total negative slack, cells and area in total
and per unit, and the ten worst endpoints of a synthesis log written by
tools/synth.tcl. A missing or unparsed section is an error."""

import argparse
import re
import sys

WORST_RE = re.compile(r"^worst slack (-?\d+(?:\.\d+)?)$")
TNS_RE = re.compile(r"^tns (-?\d+(?:\.\d+)?)$")
RESULT_RE = re.compile(r"^Note: \[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+);")
ENDPOINT_RE = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+), from (\S+)$")
MODULE_RE = re.compile(r"^=== (.+) ===$")
CELLS_RE = re.compile(r"^\s+(\d+)\s+([\d.]+) cells$")
CELL_ROW_RE = re.compile(r"^\s+(\d+)\s+([\d.]+|-)\s+(\S+)$")
SUBMODULE_RE = re.compile(r"^\s+(\d+)\s+-\s+(\S+)$")
PORTS_RE = re.compile(r"^\s+(\d+)\s+- (ports|port bits|submodules)$")
AREA_RE = re.compile(r"^\s+Chip area for (?:top )?module '\\(.+)': ([\d.]+)$")
SEQ_RE = re.compile(r"^\s+of which used for sequential elements: ")
REG_CELL_RE = re.compile(r"^sg13g2_(dfr|dfs|sdf|dll|dlh)")


class ReportError(Exception):
    pass


def unit_of(module):
    """Module name without the suffixes of parameter variants and copies."""
    return re.sub(r"(__[0-9a-f]+|\$\d+)$", "", module)


def parse(path):
    try:
        with open(path, encoding="utf-8", errors="replace") as handle:
            lines = handle.read().splitlines()
    except OSError as err:
        raise ReportError(f"cannot read {path}: {err}") from err

    worst = tns = result = None
    endpoints = []
    modules = {}
    current = None

    for number, line in enumerate(lines, 1):
        match = MODULE_RE.match(line)
        if match:
            current = {"name": match.group(1), "cells": None, "area": None,
                       "registers": 0, "children": {}, "line": number}
            modules[current["name"]] = current
            continue

        # Lines inside a cell-usage block
        if current is not None:
            if line.strip() == "":
                continue
            match = CELLS_RE.match(line)
            if match and current["cells"] is None:
                current["cells"] = int(match.group(1))
                continue
            match = PORTS_RE.match(line)
            if match:
                continue
            match = SUBMODULE_RE.match(line)
            if match:
                current["children"][match.group(2)] = int(match.group(1))
                continue
            match = CELL_ROW_RE.match(line)
            if match:
                if REG_CELL_RE.match(match.group(3)):
                    current["registers"] += int(match.group(1))
                continue
            match = AREA_RE.match(line)
            if match:
                if match.group(1) != current["name"] and current["name"] != "design hierarchy":
                    raise ReportError(f"line {number}: area of {match.group(1)} "
                                      f"inside the block of {current['name']}")
                current["area"] = float(match.group(2))
                continue
            if SEQ_RE.match(line):
                current = None
                continue
            raise ReportError(f"line {number}: unparsed line in the block of "
                              f"{current['name']}: {line.strip()}")

        match = WORST_RE.match(line)
        if match:
            worst = float(match.group(1))
            continue
        match = TNS_RE.match(line)
        if match:
            tns = float(match.group(1))
            continue
        match = RESULT_RE.match(line)
        if match:
            result = (int(match.group(1)), int(match.group(2)), float(match.group(3)))
            continue
        match = ENDPOINT_RE.match(line)
        if match:
            endpoints.append((match.group(1), float(match.group(2)), match.group(3)))

    # Sections that must be there
    if worst is None:
        raise ReportError("no worst slack in the log")
    if tns is None:
        raise ReportError("no total negative slack in the log")
    if result is None:
        raise ReportError("no result note (cells, registers, area) in the log")
    if "design hierarchy" not in modules:
        raise ReportError("no cell usage of the design hierarchy in the log")
    if len(endpoints) < 10:
        raise ReportError(f"{len(endpoints)} endpoints in the log, ten expected")
    for module in modules.values():
        if module["cells"] is None or module["area"] is None:
            raise ReportError(f"line {module['line']}: block of {module['name']} "
                              "without cells or area")
    return worst, tns, result, endpoints[:10], modules


def instance_counts(modules, top):
    counts = {top: 1}
    order = [top]
    for name in order:
        if name not in modules:
            raise ReportError(f"no cell usage block for module {name}")
        for child, number in modules[name]["children"].items():
            if child not in counts:
                order.append(child)
                counts[child] = 0
            counts[child] += counts[name] * number
    return counts


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("log")
    parser.add_argument("--top", default="bdl_ecp_top")
    parser.add_argument("--require-met", action="store_true",
                        help="fail if the worst setup slack is negative")
    args = parser.parse_args()

    try:
        worst, tns, result, endpoints, modules = parse(args.log)
        hierarchy = modules.pop("design hierarchy")
        counts = instance_counts(modules, args.top)
        unknown = sorted(set(modules) - set(counts))
        if unknown:
            raise ReportError(f"modules outside the hierarchy: {', '.join(unknown)}")

        # Per unit, all places and variants together
        units = {}
        for name, module in modules.items():
            unit = units.setdefault(unit_of(name), {"places": 0, "cells": 0, "area": 0.0,
                                                    "registers": 0})
            unit["places"] += counts[name]
            unit["cells"] += counts[name] * module["cells"]
            unit["area"] += counts[name] * module["area"]
            unit["registers"] += counts[name] * module["registers"]

        # The units must add up to the whole
        cells = sum(unit["cells"] for unit in units.values())
        area = sum(unit["area"] for unit in units.values())
        if cells != hierarchy["cells"]:
            raise ReportError(f"unit cells add up to {cells}, the hierarchy has "
                              f"{hierarchy['cells']}")
        registers = sum(unit["registers"] for unit in units.values())
        if registers != result[1]:
            raise ReportError(f"unit registers add up to {registers}, the result note "
                              f"has {result[1]}")
        if abs(area - hierarchy["area"]) > 1e-4 * hierarchy["area"]:
            raise ReportError(f"unit area adds up to {area:.1f}, the hierarchy has "
                              f"{hierarchy['area']:.1f}")
    except ReportError as err:
        print(f"syn_report: {err}", file=sys.stderr)
        return 1

    print(f"worst setup slack   {worst:10.3f} ns")
    print(f"total negative      {tns:10.3f} ns")
    print(f"cells               {hierarchy['cells']:10d}")
    print(f"registers           {result[1]:10d}")
    print(f"area                {hierarchy['area'] / 1e6:10.3f} mm2")
    print()
    print(f"{'unit':<18} {'places':>6} {'cells':>9} {'registers':>9} {'area um2':>12} {'share':>6}")
    for name, unit in sorted(units.items(), key=lambda item: -item[1]["area"]):
        print(f"{name:<18} {unit['places']:>6} {unit['cells']:>9} {unit['registers']:>9} "
              f"{unit['area']:>12.0f} {100 * unit['area'] / hierarchy['area']:>5.1f}%")
    print()
    print(f"{'slack ns':>9}  start -> end")
    for end, slack, start in endpoints:
        print(f"{slack:>9.3f}  {start} -> {end}")

    if args.require_met and worst < 0:
        print(f"syn_report: the clock is missed by {-worst:.3f} ns", file=sys.stderr)
        return 2
    return 0


if __name__ == "__main__":
    sys.exit(main())

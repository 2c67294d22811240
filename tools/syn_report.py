#!/usr/bin/env python3
# ============================================================================
# syn_report.py : timing, cells and area from a gatesyn log
# ============================================================================
"""Print the worst slack, the total negative slack, cells and area in total
and per unit, and the ten worst endpoints of a synthesis log written by
tools/synth.tcl, with the units of the top timed alone by tools/time_unit.tcl
(logs in the folder units beside the log). A missing or unparsed section is
an error."""

import argparse
import os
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
BETWEEN_MARK = "paths between units"
UNIT_WORST_RE = re.compile(r"^worst slack (-?\d+(?:\.\d+)?|none)$")
AREA_LINE_RE = re.compile(r"^area ([\d.]+)$")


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
    between = None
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
        if line == BETWEEN_MARK:
            between = []
            continue
        match = ENDPOINT_RE.match(line)
        if match:
            entry = (match.group(1), float(match.group(2)), match.group(3))
            (endpoints if between is None else between).append(entry)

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
    if between is not None and not between:
        raise ReportError("no timed path between units in the log")
    return worst, tns, result, endpoints[:10], between, modules


def parse_unit(path):
    """Worst slack (None without a timed path), endpoints and area of a log
    of tools/time_unit.tcl."""
    try:
        with open(path, encoding="utf-8", errors="replace") as handle:
            lines = handle.read().splitlines()
    except OSError as err:
        raise ReportError(f"cannot read {path}: {err}") from err

    worst = area = None
    endpoints = []
    for line in lines:
        match = UNIT_WORST_RE.match(line)
        if match:
            worst = match.group(1)
            continue
        match = ENDPOINT_RE.match(line)
        if match:
            endpoints.append((match.group(1), float(match.group(2)), match.group(3)))
            continue
        match = AREA_LINE_RE.match(line)
        if match:
            area = float(match.group(1))

    if worst is None or area is None:
        raise ReportError(f"{path}: no worst slack or area")
    if worst == "none":
        return None, [], area
    if not endpoints:
        raise ReportError(f"{path}: a worst slack without endpoints")
    return float(worst), endpoints, area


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
    parser.add_argument("--list-units", action="store_true",
                        help="print the modules of the top's units, one a line, and stop")
    args = parser.parse_args()

    try:
        worst, tns, result, endpoints, between, modules = parse(args.log)
        hierarchy = modules.pop("design hierarchy")
        counts = instance_counts(modules, args.top)
        unknown = sorted(set(modules) - set(counts))
        if unknown:
            raise ReportError(f"modules outside the hierarchy: {', '.join(unknown)}")

        top_units = sorted(modules[args.top]["children"])
        if args.list_units:
            print("\n".join(top_units))
            return 0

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

        # The units of the top, each timed alone
        alone = {}
        if top_units:
            if between is None:
                raise ReportError("no section of paths between units in the log")
            folder = os.path.join(os.path.dirname(args.log), "units")
            for name in top_units:
                alone[name] = parse_unit(os.path.join(folder, name + ".log"))
    except ReportError as err:
        print(f"syn_report: {err}", file=sys.stderr)
        return 1

    # The worst slack is the lesser of the units alone and the paths between
    # them. The whole netlist is timed with the wires of its own area.
    gate = worst
    if alone:
        inside = min((slack for slack, _, _ in alone.values() if slack is not None),
                     default=None)
        gate = between[0][1] if inside is None else min(inside, between[0][1])

    print(f"worst setup slack   {gate:10.3f} ns")
    if alone:
        print("  inside units            none" if inside is None
              else f"  inside units      {inside:10.3f} ns")
        print(f"  between units     {between[0][1]:10.3f} ns")
        print(f"whole netlist       {worst:10.3f} ns")
        print(f"  total negative    {tns:10.3f} ns")
    else:
        print(f"total negative      {tns:10.3f} ns")
    print(f"cells               {hierarchy['cells']:10d}")
    print(f"registers           {result[1]:10d}")
    print(f"area                {hierarchy['area'] / 1e6:10.3f} mm2")
    print()
    print(f"{'unit':<18} {'places':>6} {'cells':>9} {'registers':>9} {'area um2':>12} {'share':>6}")
    for name, unit in sorted(units.items(), key=lambda item: -item[1]["area"]):
        print(f"{name:<18} {unit['places']:>6} {unit['cells']:>9} {unit['registers']:>9} "
              f"{unit['area']:>12.0f} {100 * unit['area'] / hierarchy['area']:>5.1f}%")

    if alone:
        print()
        print(f"{'unit timed alone':<20} {'places':>6} {'slack ns':>9}  start -> end")
        for name, (slack, ends, _) in sorted(alone.items()):
            places = counts[name]
            if slack is None:
                print(f"{name:<20} {places:>6} {'none':>9}")
            else:
                end, _, start = ends[0]
                print(f"{name:<20} {places:>6} {slack:>9.3f}  {start} -> {end}")
        print()
        print(f"{'slack ns':>9}  start -> end, between units")
        for end, slack, start in between[:10]:
            print(f"{slack:>9.3f}  {start} -> {end}")
    else:
        print()
        print(f"{'slack ns':>9}  start -> end")
        for end, slack, start in endpoints:
            print(f"{slack:>9.3f}  {start} -> {end}")

    if args.require_met and gate < 0:
        print(f"syn_report: the clock is missed by {-gate:.3f} ns", file=sys.stderr)
        return 2
    return 0


if __name__ == "__main__":
    sys.exit(main())

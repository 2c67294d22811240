#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : layout figures of each unit run
# ============================================================================

import re
import sys
from pathlib import Path

PLATFORM = "ihp-sg13g2"
CORNERS = ("slow", "fast")

SLACK_RE = re.compile(r"^slack (\w+)\s+setup\s+(\S+)\s+hold\s+(\S+)$")
PORTS_RE = re.compile(r"^ports (\w+)\s+input\s+(\S+)\s+output\s+(\S+)$")
AREA_RE = re.compile(r"^Design area ([\d.]+) um\^2 ([\d.]+)% utilization\.$")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text()


def parse_signoff(text, path):
    figures = {}
    for line in text.splitlines():
        line = line.strip()
        if not line:
            continue
        match = SLACK_RE.match(line)
        if match:
            figures[f"setup_{match[1]}"] = float(match[2])
            figures[f"hold_{match[1]}"] = float(match[3])
            continue
        match = PORTS_RE.match(line)
        if match:
            figures[f"input_{match[1]}"] = port_slack(match[2], path)
            figures[f"output_{match[1]}"] = port_slack(match[3], path)
            continue
        match = AREA_RE.match(line)
        if match:
            figures["area"] = float(match[1])
            figures["util"] = float(match[2])
            continue
        if line.startswith("unrouted nets "):
            figures["unrouted"] = int(line.split()[-1])
            continue
        if line.startswith("cells "):
            figures["cells"] = int(line.split()[-1])
            continue
        raise ReportError(f"{path}: unparsed line '{line}'")
    needed = [f"{kind}_{corner}" for corner in CORNERS
              for kind in ("setup", "hold", "input", "output")]
    needed += ["area", "util", "unrouted", "cells"]
    for key in needed:
        if key not in figures:
            raise ReportError(f"{path}: no {key}")
    return figures


# A unit without a path of that kind reports none
def port_slack(text, path):
    if text == "none":
        return None
    try:
        return float(text)
    except ValueError:
        raise ReportError(f"{path}: unparsed port slack '{text}'") from None


def signed(value):
    return "none" if value is None else f"{value:+.3f}"


def drc_count(log_text, path):
    # Last count of the detailed router, after its final iteration
    counts = re.findall(r"Number of violations = (\d+)", log_text)
    if not counts:
        raise ReportError(f"{path}: no violation count")
    return int(counts[-1])


def unit_figures(folder):
    unit = folder.name
    base = folder / "flow"
    reports = base / "reports" / PLATFORM / unit / "base"
    logs = base / "logs" / PLATFORM / unit / "base"

    figures = parse_signoff(read(reports / "signoff.rpt"), reports / "signoff.rpt")
    figures["drc"] = drc_count(read(logs / "5_2_route.log"), logs / "5_2_route.log")

    commit_lines = read(folder / "commit.txt").split()
    if not commit_lines:
        raise ReportError(f"{folder / 'commit.txt'}: empty")
    figures["commit"] = commit_lines[0][:10] + ("+" if len(commit_lines) > 1 else "")

    status = read(folder / "eq" / "status.txt").strip()
    if not re.fullmatch(r"exit \d+", status):
        raise ReportError(f"{folder / 'eq' / 'status.txt'}: unparsed '{status}'")
    figures["equal"] = status == "exit 0"
    return figures


def passes(figures):
    slacks = [figures[f"{kind}_{corner}"] for corner in CORNERS
              for kind in ("setup", "hold", "input", "output")]
    slacks = [slack for slack in slacks if slack is not None]
    return (min(slacks) >= 0.0 and figures["drc"] == 0 and figures["unrouted"] == 0
            and figures["equal"])


def main(folders):
    print("| Unit | Commit | Cells | Cell area (um2) | Util. | Setup slow | Hold slow "
          "| Setup fast | Hold fast | Input slow | Output slow | DRC | Unrouted | Equal | Result |")
    print("|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|")
    failed = False
    for folder in map(Path, folders):
        try:
            figures = unit_figures(folder)
        except ReportError as error:
            print(f"| {folder.name} | {error} |")
            failed = True
            continue
        ok = passes(figures)
        failed |= not ok
        print(f"| {folder.name} | {figures['commit']} | {figures['cells']:,} "
              f"| {figures['area']:,.0f} | {figures['util']:.0f}% "
              f"| {figures['setup_slow']:+.3f} | {figures['hold_slow']:+.3f} "
              f"| {figures['setup_fast']:+.3f} | {figures['hold_fast']:+.3f} "
              f"| {signed(figures['input_slow'])} | {signed(figures['output_slow'])} "
              f"| {figures['drc']} | {figures['unrouted']} "
              f"| {'yes' if figures['equal'] else 'no'} | {'pass' if ok else 'FAIL'} |")
    return 1 if failed else 0


if __name__ == "__main__":
    if len(sys.argv) < 2:
        sys.exit("usage: pnr_report.py UNIT_FOLDER...")
    sys.exit(main(sys.argv[1:]))

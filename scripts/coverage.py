#!/usr/bin/env python3
# =============================================================================
# coverage.py : merged RTL coverage and cover points
# =============================================================================
"""Merge the Verilator coverage files of the tests and check the figures.

Every test of the list must have left its data file. The files are merged by
verilator_coverage, and the merged file is read for the RTL under rtl/ only:
a line is covered when a line point that spans it was hit, and a branch is one
arm of an if, else or case item, or a branch point. Exclusions come from one
file with a reason on every line. Every covergroup bin must be hit.
"""
import argparse
import collections
import pathlib
import re
import subprocess
import sys

TARGET = 90.0
BRANCH_ARMS = {"if", "else", "elsif", "case"}


def read_list(path):
    names = []
    for raw in pathlib.Path(path).read_text().splitlines():
        line = raw.split("#", 1)[0].strip()
        if line:
            names.append(line.split()[0])
    return names


def body_lines(source, name):
    """First and last line of a function body or of a whole property."""
    lines = pathlib.Path(source).read_text().splitlines()
    function = name.endswith("()")
    word = name[:-2] if function else name
    opener = (re.compile(rf"\bfunction\b.*\b{word}\s*\(") if function
              else re.compile(rf"\bproperty\s+{word}\b"))
    closer = "endfunction" if function else "endproperty"
    starts = [index for index, text in enumerate(lines) if opener.search(text)]
    if len(starts) != 1:
        return None
    for index in range(starts[0] + 1, len(lines)):
        if lines[index].strip().startswith(closer):
            return (starts[0] + 2, index) if function else (starts[0] + 1, index + 1)
    return None


def read_exclusions(path):
    """File, first line, last line and reason of each exclusion.

    A range is FILE:LINE, FILE:FIRST-LAST, FILE:NAME() for the body of a
    function or FILE:NAME for a whole property, so that a named range
    follows its code through later edits.
    """
    rules = []
    for number, raw in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        match = re.fullmatch(r"(\S+?):(?:(\d+)(?:-(\d+))?|(\w+(?:\(\))?))\s+(\S.*)", line)
        if not match:
            sys.exit(f"coverage: unparsed exclusion at {path}:{number}: {raw!r}")
        if match.group(4):
            found = body_lines(match.group(1), match.group(4))
            if found is None:
                sys.exit(f"coverage: exclusion at {path}:{number} names no single "
                         f"{match.group(4)} in {match.group(1)}")
            first, last = found
        else:
            first = int(match.group(2))
            last = int(match.group(3) or first)
        rules.append({"file": match.group(1), "first": first, "last": last,
                      "reason": match.group(5), "used": 0, "where": f"{path}:{number}"})
    return rules


def read_points(path):
    """Coverage points of a data file as dictionaries with their count."""
    points = []
    for raw in pathlib.Path(path).read_text(errors="replace").splitlines():
        if raw.startswith("#") or not raw.strip():
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", raw)
        if not match:
            sys.exit(f"coverage: unparsed line in {path}: {raw[:80]!r}")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def span(point):
    """Source lines of a line point."""
    lines = set()
    for part in point.get("S", point.get("l", "")).split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def excluded(rules, source, line):
    for rule in rules:
        if rule["file"] == source and rule["first"] <= line <= rule["last"]:
            rule["used"] += 1
            return True
    return False


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests.txt")
    parser.add_argument("--build", default="build/cov")
    parser.add_argument("--exclude", default="dv/coverage_exclusions.txt")
    parser.add_argument("--only", default="")
    parser.add_argument("--skip", default="")
    parser.add_argument("--known", default="dv/known_issues.txt")
    options = parser.parse_args()

    build = pathlib.Path(options.build)
    names = read_list(options.list)
    if options.only:
        names = [name for name in names if name in set(options.only.split(","))]
    if options.skip:
        names = [name for name in names if name not in set(options.skip.split(","))]
    if not names:
        sys.exit("coverage: no test selected")
    # A listed known issue that fails writes no data, and is left out by name
    known = set()
    known_path = pathlib.Path(options.known)
    if known_path.is_file():
        for raw in known_path.read_text().splitlines():
            if raw.strip() and not raw.startswith("#"):
                known.add(raw.split()[0])
    left_out = [name for name in names
                if name in known and not (build / f"{name}.dat").is_file()]
    for name in left_out:
        print(f"coverage: {name} left out, a known issue that failed and wrote no data")
    names = [name for name in names if name not in left_out]
    files = [build / f"{name}.dat" for name in names]
    missing = [str(path) for path in files if not path.is_file()]
    if missing:
        sys.exit("coverage: missing data files: " + " ".join(missing))

    # Merge
    merged = build / "merged.dat"
    merged.unlink(missing_ok=True)
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(f) for f in files],
                   check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(build / "merged.info"),
                    str(merged)], check=True)
    points = read_points(merged)
    rules = read_exclusions(options.exclude)

    # Lines and branches of the RTL
    # Instances of one module are counted once: a point is hit in any of them
    line_hits = collections.defaultdict(int)
    branch_hits = collections.defaultdict(int)
    bins = []
    for point in points:
        source = point.get("f", "")
        kind = point.get("t", "")
        if kind == "covergroup":
            bins.append(point)
            continue
        if not source.startswith("rtl/"):
            continue
        if kind in ("line", "branch"):
            for line in span(point):
                key = (source, line)
                line_hits[key] = max(line_hits[key], point["count"])
        if kind == "branch" or (kind == "line" and point.get("o") in BRANCH_ARMS):
            key = (source, int(point["l"]), int(point.get("n", 0)), point.get("o", ""))
            branch_hits[key] = max(branch_hits[key], point["count"])

    line_total = line_hit = 0
    uncovered = []
    for (source, line), count in sorted(line_hits.items()):
        if excluded(rules, source, line):
            continue
        line_total += 1
        line_hit += count > 0
        if count == 0:
            uncovered.append(f"{source}:{line} line")
    branch_total = branch_hit = 0
    for (source, line, column, arm), count in sorted(branch_hits.items()):
        if excluded(rules, source, line):
            continue
        branch_total += 1
        branch_hit += count > 0
        if count == 0:
            uncovered.append(f"{source}:{line} branch {arm} column {column}")
    (build / "uncovered.txt").write_text("".join(line + "\n" for line in uncovered))

    failures = []
    for rule in rules:
        if not rule["used"]:
            failures.append(f"exclusion {rule['where']} matches no RTL point")
    if line_total == 0 or branch_total == 0:
        failures.append("no RTL line or branch point in the data")
    line_pct = 100.0 * line_hit / max(line_total, 1)
    branch_pct = 100.0 * branch_hit / max(branch_total, 1)
    print(f"tests merged:    {len(files)}")
    print(f"exclusions:      {len(rules)} ranges from {options.exclude}")
    print(f"line coverage:   {line_hit}/{line_total} = {line_pct:.1f} %")
    print(f"branch coverage: {branch_hit}/{branch_total} = {branch_pct:.1f} %")
    print(f"not covered:     {len(uncovered)} points, listed in {build / 'uncovered.txt'}")
    if line_pct < TARGET:
        failures.append(f"line coverage {line_pct:.1f} % is below {TARGET:.0f} %")
    if branch_pct < TARGET:
        failures.append(f"branch coverage {branch_pct:.1f} % is below {TARGET:.0f} %")

    # Cover points of the test plan
    empty = [point for point in bins if point["count"] == 0]
    print(f"cover bins:      {len(bins) - len(empty)}/{len(bins)} hit")
    for point in empty:
        failures.append(f"cover bin {point.get('h', '?')} never hit ({point.get('f')}:{point.get('l')})")
    if not bins:
        failures.append("no covergroup bin in the data")

    for failure in failures:
        print(f"coverage: {failure}")
    print("coverage: " + ("FAIL" if failures else "PASS"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

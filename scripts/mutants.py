#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run one-line RTL faults
# =============================================================================
"""Draw one-line faults into dv/mutants/table.tsv, or run the table.

draw: candidate lines of each unit (logic lines outside assertion blocks
that an operator of the fixed list applies to) are drawn with shuf from a
fixed random source, half from control units and half from datapath units.
Rows are only ever appended; a line already in the table is not drawn again.

run: each row is applied to a copy of the tree under build/mutants/ and the
row's test is run there through `make test ONLY=<test>`. A failing test kills
the mutant. A copy that does not build is reported as such and counts as no
kill. Rows with a waiver in dv/mutants/waivers.tsv are reported, not counted.
"""
import argparse
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.tsv"
HEADER = "id\tclass\tfile\tline\told\tnew\ttest"

# unit: (class, files, test)
UNITS = {
    "pseq":       ("control",  ["rtl/bdl_pseq.sv"], "pseq"),
    "slot_sched": ("control",  ["rtl/bdl_slot_sched.sv"], "slot_sched"),
    "ring":       ("control",  ["rtl/bdl_ring.sv", "rtl/bdl_axi_mgr.sv"], "bus"),
    "csr":        ("control",  ["rtl/bdl_csr.sv", "rtl/bdl_keyslot.sv", "rtl/bdl_fault.sv"], "csr"),
    "comb":       ("control",  ["rtl/bdl_comb.sv"], "comb"),
    "ctx":        ("control",  ["rtl/bdl_ctx.sv"], "ctx"),
    "memop":      ("control",  ["rtl/bdl_memop.sv"], "memop"),
    "mont_mul":   ("datapath", ["rtl/bdl_mont_mul.sv", "rtl/bdl_mont_resolve.sv",
                                "rtl/bdl_csa_tree.sv"], "mont_mul"),
    "frf":        ("datapath", ["rtl/bdl_frf.sv", "rtl/bdl_alu.sv"], "frf"),
    "scalar":     ("datapath", ["rtl/bdl_scalar.sv"], "scalar"),
}

# Fixed operator list, tried in this order on the right-hand side of a line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<=\s)&(?=\s)", "|"),
    (r"(?<=\s)\|(?=\s)", "&"),
    (r"(?<=\s)\^(?=\s)", "&"),
    (r"(?<=\s)\+(?=\s)", "-"),
    (r"(?<=\s)-(?=\s)", "+"),
    (r"(?<=\s)>=(?=\s)", ">"),
    (r"(?<=\s)<(?=\s)", "<="),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?=[\w(])", ""),
    (r"~(?=[\w(])", ""),
]

ASSIGN = re.compile(r"(<=|=)(?!=)")


def logic_lines(path):
    """Yield (number, text) of lines outside assertion blocks and comments."""
    depth = 0
    for number, text in enumerate(path.read_text().splitlines(), 1):
        stripped = text.strip()
        if stripped.startswith("`ifndef SYNTHESIS"):
            depth += 1
            continue
        if depth and stripped.startswith("`endif"):
            depth -= 1
            continue
        if depth or not stripped or stripped.startswith("//"):
            continue
        if re.match(r"(localparam|parameter|typedef|input|output|logic|import|module|"
                    r"endmodule|function|endfunction|package)\b", stripped):
            continue
        yield number, text


def mutate(text):
    """Apply the first operator that matches the right-hand side."""
    code = text.split("//", 1)[0]
    match = ASSIGN.search(code)
    start = match.end() if match else 0
    if re.match(r"\s*(if|else if|assert|case)\b", code):
        start = 0
    for pattern, replacement in OPERATORS:
        found = re.compile(pattern).search(code, start)
        if found:
            return text[:found.start()] + replacement + text[found.end():]
    return None


def read_table():
    if not TABLE.exists():
        return []
    rows = []
    for line in TABLE.read_text().splitlines()[1:]:
        if line.strip():
            rows.append(line.split("\t"))
    return rows


def shuf(items, seed):
    source = ROOT / "build" / "mutants" / f"random-{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((str(seed) * 4096).encode())
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items),
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def draw(count, seed, units):
    rows = read_table()
    taken = {(row[2], row[3]) for row in rows}
    next_id = len(rows) + 1
    per_class = {"control": count // 2, "datapath": count - count // 2}
    added = []
    for klass, wanted in per_class.items():
        candidates = []
        for unit, (unit_class, files, test) in UNITS.items():
            if unit_class != klass or (units and unit not in units):
                continue
            for name in files:
                path = ROOT / name
                if not path.exists():
                    continue
                for number, text in logic_lines(path):
                    if (name, str(number)) not in taken and mutate(text) is not None:
                        candidates.append(f"{name}:{number}:{test}")
        for entry in shuf(candidates, seed)[:wanted]:
            name, number, test = entry.split(":")
            text = (ROOT / name).read_text().splitlines()[int(number) - 1]
            new = mutate(text)
            added.append([f"M{next_id:02d}", klass, name, number, text.strip(), new.strip(), test])
            next_id += 1
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with open(TABLE, "w") as handle:
        handle.write(HEADER + "\n")
        for row in rows + added:
            handle.write("\t".join(row) + "\n")
    print(f"mutants: {len(added)} rows added, {len(rows) + len(added)} in the table")


def run(only):
    rows = read_table()
    waivers = {}
    if WAIVERS.exists():
        for line in WAIVERS.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                ident, _, reason = line.partition("\t")
                waivers[ident] = reason
    killed = survived = broken = 0
    for row in rows:
        ident, klass, name, number, old, new, test = row
        if only and ident not in only:
            continue
        work = ROOT / "build" / "mutants" / ident
        if work.exists():
            shutil.rmtree(work)
        work.mkdir(parents=True)
        for part in ("rtl", "dv", "scripts", "tools", "syn", "Makefile"):
            source = ROOT / part
            if source.is_dir():
                shutil.copytree(source, work / part)
            else:
                shutil.copy(source, work / part)
        lines = (work / name).read_text().splitlines()
        index = int(number) - 1
        if index >= len(lines) or lines[index].strip() != old:
            # A line moved by edits above it is followed to the nearest line
            # with the drawn text
            matches = [i for i, text in enumerate(lines) if text.strip() == old]
            if not matches:
                print(f"{ident} GONE     {name}:{number} no longer holds the drawn text")
                broken += 1
                continue
            index = min(matches, key=lambda i: abs(i - index))
        lines[index] = lines[index].replace(old, new)
        (work / name).write_text("\n".join(lines) + "\n")
        result = subprocess.run(["make", "-s", "--no-print-directory", "test", f"ONLY={test}",
                                 "BUILD=build"], cwd=work, capture_output=True, text=True)
        log = result.stdout + result.stderr
        build_failed = "BUILD-FAIL" in log
        if result.returncode != 0 and not build_failed:
            verdict = "KILLED"
            killed += 1
        elif build_failed:
            verdict = "NO-BUILD"
            broken += 1
        elif ident in waivers:
            verdict = "WAIVED"
        else:
            verdict = "SURVIVED"
            survived += 1
        print(f"{ident} {verdict:9s}{klass:9s}{name}:{number}  {old}  ->  {new}  [{test}]")
    print(f"mutants: {killed} killed, {survived} survived, {broken} not built or gone")
    return 0 if survived == 0 and broken == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    drawing = sub.add_parser("draw")
    drawing.add_argument("--count", type=int, default=30)
    drawing.add_argument("--seed", type=int, default=20261220)
    drawing.add_argument("--units", default="")
    running = sub.add_parser("run")
    running.add_argument("--only", default="")
    options = parser.parse_args()
    if options.command == "draw":
        draw(options.count, options.seed, set(filter(None, options.units.split(","))))
        return 0
    return run(set(filter(None, options.only.split(","))))


if __name__ == "__main__":
    sys.exit(main())

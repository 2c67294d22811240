#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run one-line RTL faults
# =============================================================================
"""Draw one-line faults into dv/mutants/table.tsv, or run the table.

draw: candidate lines of each unit (logic lines outside assertion blocks
that an operator of the fixed list applies to) are drawn with shuf from a
fixed random source, half from control units and half from datapath units,
or all from one class with --class. With --since REV only lines added or
changed since that revision are candidates. Rows are only ever appended; a
line already in the table is not drawn again.

run: each row is applied to its own copy of the tree under build/mutants/
(or --build).
A row's test runs there through `make test ONLY=<test>`, and a failing test
kills the mutant. A row whose test reads eqy:MODULE is instead checked by eqy
against the unmutated copy on that module alone. A build error, a wall-clock
time-out or an undecided proof is no kill. A surviving row with a waiver in
dv/mutants/waivers.tsv (at most two, each with a reason) is reported as
waived.

follow: after edits above drawn lines, moves each row's line number to where
its text went since a given revision, found by a diff of the file.
"""
import argparse
import collections
import concurrent.futures
import difflib
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.tsv"
HEADER = "id\tclass\tfile\tline\told\tnew\ttest"
COPIED = ("rtl", "dv", "scripts", "tools", "syn", "Makefile")
PROOF_PREFIX = "eqy:"
# Signals of a module that are no cut point of its equivalence runs, and
# modules that its runs read whole instead of boxing them
NO_CUT = {"bdl_mont_mul": ["operand_q", "total", "u_*"], "bdl_scalar": ["step_majority"]}
UNBOXED = {"bdl_mont_mul": ["bdl_csa_tree", "bdl_mont_resolve"]}
MAX_WAIVERS = 2
SETTLED = {"KILLED", "PROVED", "WAIVED"}

# unit: (class, files, test)
UNITS = {
    "pseq":       ("control",  ["rtl/bdl_pseq.sv"], "pseq"),
    "slot_sched": ("control",  ["rtl/bdl_slot_sched.sv"], "slot_sched"),
    "ring":       ("control",  ["rtl/bdl_ring.sv", "rtl/bdl_ring_fetch.sv",
                                "rtl/bdl_axi_mgr.sv"], "bus"),
    "csr":        ("control",  ["rtl/bdl_csr.sv", "rtl/bdl_keyslot.sv", "rtl/bdl_fault.sv"], "csr"),
    "comb":       ("control",  ["rtl/bdl_comb.sv"], "comb"),
    "ctx":        ("control",  ["rtl/bdl_ctx.sv", "rtl/bdl_ctx_job.sv", "rtl/bdl_ctx_intake.sv",
                                "rtl/bdl_ctx_hash.sv"], "ctx"),
    "memop":      ("control",  ["rtl/bdl_memop.sv", "rtl/bdl_tbuild.sv"], "memop"),
    "engine":     ("control",  ["rtl/bdl_engine.sv"], "top_hard_rows"),
    "glue":       ("control",  ["rtl/bdl_glue.sv"], "top_group_faults"),
    "mont_mul":   ("datapath", ["rtl/bdl_mont_mul.sv", "rtl/bdl_mont_resolve.sv",
                                "rtl/bdl_csa_tree.sv"], "mont_mul"),
    "frf":        ("datapath", ["rtl/bdl_frf.sv", "rtl/bdl_alu.sv"], "frf"),
    "scalar":     ("datapath", ["rtl/bdl_scalar.sv"], "scalar"),
    "hash":       ("datapath", ["rtl/bdl_hash.sv"], "hash"),
    "segdec":     ("datapath", ["rtl/bdl_segdec.sv"], "segdec"),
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


def changed_lines(name, since):
    """Line numbers of a file that were added or changed since a revision."""
    result = subprocess.run(["git", "diff", "-U0", since, "--", name], cwd=ROOT,
                            capture_output=True, text=True, check=True)
    if not result.stdout and subprocess.run(
            ["git", "cat-file", "-e", f"{since}:{name}"], cwd=ROOT,
            capture_output=True).returncode != 0:
        return None
    lines = set()
    for hunk in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.M):
        first, length = int(hunk.group(1)), int(hunk.group(2) or 1)
        lines.update(range(first, first + length))
    return lines


def draw(count, seed, units, klass=None, since=None):
    rows = read_table()
    taken = {(row[2], row[3]) for row in rows}
    next_id = max((int(row[0][1:]) for row in rows), default=0) + 1
    if klass:
        per_class = {klass: count}
    else:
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
                changed = changed_lines(name, since) if since else None
                for number, text in logic_lines(path):
                    if changed is not None and number not in changed:
                        continue
                    if (name, str(number)) not in taken and mutate(text) is not None:
                        candidates.append(f"{name}:{number}:{test}")
        for entry in shuf(candidates, seed)[:wanted]:
            name, number, test = entry.split(":")
            text = (ROOT / name).read_text().splitlines()[int(number) - 1]
            new = mutate(text)
            added.append([f"M{next_id:02d}", klass, name, number, text.strip(), new.strip(), test])
            next_id += 1
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    write_table(rows + added)
    print(f"mutants: {len(added)} rows added, {len(rows) + len(added)} in the table")


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write(HEADER + "\n")
        for row in rows:
            handle.write("\t".join(row) + "\n")


def follow(since):
    """Move each row's line column to where edits since a revision put it."""
    rows = read_table()
    lost = 0
    for row in rows:
        name, number, old = row[2], int(row[3]), row[4]
        current = (ROOT / name).read_text().splitlines()
        if number <= len(current) and current[number - 1].strip() == old:
            continue
        earlier = subprocess.run(["git", "show", f"{since}:{name}"], cwd=ROOT,
                                 capture_output=True, text=True).stdout.splitlines()
        moved = None
        if number <= len(earlier) and earlier[number - 1].strip() == old:
            matcher = difflib.SequenceMatcher(None, earlier, current, autojunk=False)
            for start, target, size in matcher.get_matching_blocks():
                if start <= number - 1 < start + size:
                    moved = target + number - start
        if moved is None:
            print(f"{row[0]} {name}:{number} not found, edit the row by hand")
            lost += 1
            continue
        print(f"{row[0]} {name}:{number} -> {moved}")
        row[3] = str(moved)
    write_table(rows)
    return 0 if lost == 0 else 1


def read_waivers():
    waivers = {}
    if WAIVERS.exists():
        for line in WAIVERS.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                ident, _, reason = line.partition("\t")
                if not reason.strip():
                    sys.exit(f"mutants: waiver of {ident} has no reason")
                waivers[ident.strip()] = reason.strip()
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"mutants: {len(waivers)} waivers, at most {MAX_WAIVERS} allowed")
    return waivers


def copy_tree(destination):
    if destination.exists():
        shutil.rmtree(destination)
    destination.mkdir(parents=True)
    for part in COPIED:
        source = ROOT / part
        if source.is_dir():
            shutil.copytree(source, destination / part)
        else:
            shutil.copy(source, destination / part)


def locate(lines, number, old):
    """Index of the drawn line, or None with the reason it was not found."""
    index = number - 1
    if index < len(lines) and lines[index].strip() == old:
        return index, ""
    # A line moved by edits above it is followed only where its text is unique
    matches = [i for i, text in enumerate(lines) if text.strip() == old]
    if len(matches) == 1:
        return matches[0], f"followed to line {matches[0] + 1}"
    if not matches:
        return None, "no line holds the drawn text"
    return None, f"text on {len(matches)} lines, none at the drawn one"


def command(args, cwd, log, timeout, env=None):
    """Run args in its own process group; return code, output, timed out."""
    with open(log, "w") as handle:
        process = subprocess.Popen(args, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   env=env, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
            timed_out = False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            code = process.wait()
            timed_out = True
    return code, pathlib.Path(log).read_text(errors="replace"), timed_out


def run_test(work, test, timeout):
    code, log, timed_out = command(["make", "-s", "--no-print-directory", "test",
                                    f"ONLY={test}", "JOBS=1"], work, work / "test.log", timeout)
    if timed_out:
        return "TIMEOUT", f"no result within {timeout} s"
    if "BUILD-FAIL" in log:
        return "NO-BUILD", "the mutated copy does not build"
    if code != 0 and re.search(rf"^FAIL\s+{re.escape(test)}\s", log, re.M):
        return "KILLED", ""
    if code == 0 and re.search(rf"^PASS\s+{re.escape(test)}\s", log, re.M):
        return "SURVIVED", ""
    return "ERROR", f"unexpected test output, see {work / 'test.log'}"


def proof_config(base, work, top, mutated):
    files = [line.strip() for line in (base / "rtl" / "bdl.f").read_text().splitlines()
             if line.strip() and not line.startswith("#")]
    # Modules other than the mutated one are identical on both sides, so they
    # are boxed; a mutated package reaches every module and boxes none.
    boxed = []
    if mutated == f"rtl/{top}.sv":
        boxed = [pathlib.Path(name).stem for name in files
                 if not name.endswith("_pkg.sv") and pathlib.Path(name).stem != top
                 and pathlib.Path(name).stem not in UNBOXED.get(top, [])]
    options = " ".join(f"--blackboxed-module {name}" for name in boxed)
    # Both sides start from the reset state, which is all zeros in the units
    # proved this way.
    sides = []
    for side, tree in (("gold", base), ("gate", work)):
        sources = " ".join(str(tree / name) for name in files)
        sides.append(f"[{side}]\n"
                     f"read_slang -D SYNTHESIS {options} {sources} --top {top}\n"
                     f"prep -top {top}\n"
                     f"memory_map\n"
                     f"opt -fast\n"
                     f"async2sync\n"
                     f"setundef -init -zero\n")
    # Wires inside generate blocks are not cut points, so that a unit built
    # of many small blocks (the segment decoder has four wires per chunk,
    # about 2,000) is not split into a partition for each of them.
    # eqy fails to prove the unmutated multiplier equal to itself otherwise.
    # Its operand register has two pass bits that nothing drives, which the
    # partitioning turns into a free input on each side, and a boxed
    # adder tree keeps the port widths of its defaults. The trees are read
    # whole, and their wires, the operand register and the final sum are no
    # cut points, which leaves 33 partitions. The top bit of the scalar
    # unit's digit-step majority is dropped by the carry shift, and as a
    # partition of its own it fails even with the unit unmutated, so it
    # folds into the carry's partition instead.
    nomatch = ["g_*"] + NO_CUT.get(top, [])
    partitions = ("[match *]\n" + "".join("gold-nomatch %s\n" % name for name in nomatch) +
                  "\n[collect *]\njoin *\n")
    strategies = ("[strategy induction]\nuse sby\nengine smtbmc yices\ndepth 2\nxprop off\n\n"
                  "[strategy pdr]\nuse sby\nengine abc pdr\nxprop off\n")
    return "\n".join(sides) + "\n" + partitions + "\n" + strategies


def run_proof(base, work, top, mutated, timeout):
    proof = work / "eqy"
    proof.mkdir()
    (proof / "mutant.eqy").write_text(proof_config(base, work, top, mutated))
    env = dict(os.environ, TMPDIR="/tmp")
    code, log, timed_out = command(["eqy", "-f", "-j1", "-d", "run", "mutant.eqy"], proof,
                                   proof / "eqy.log", timeout, env)
    if timed_out:
        return "TIMEOUT", f"equivalence not decided within {timeout} s"
    if code == 0 and "DONE (PASS" in log:
        return "PROVED", f"equivalence of {top}"
    if "Failed to prove" in log or "DONE (FAIL" in log:
        return "NOT-PROVED", f"see {proof / 'eqy.log'}"
    return "ERROR", f"equivalence run failed, see {proof / 'eqy.log'}"


def run_row(row, base, waivers, options):
    ident, klass, name, number, old, new, test = row
    work = pathlib.Path(options.build).resolve() / ident
    copy_tree(work)
    path = work / name
    lines = path.read_text().splitlines()
    index, note = locate(lines, int(number), old)
    if index is None:
        return "GONE", note
    mutated = lines[index].replace(old, new)
    if mutated == lines[index]:
        return "ERROR", "the new text leaves the line unchanged"
    lines[index] = mutated
    path.write_text("\n".join(lines) + "\n")
    if test.startswith(PROOF_PREFIX):
        verdict, detail = run_proof(base, work, test[len(PROOF_PREFIX):], name,
                                    options.proof_timeout)
    else:
        verdict, detail = run_test(work, test, options.timeout)
    if verdict == "SURVIVED" and ident in waivers:
        verdict, detail = "WAIVED", waivers[ident]
    return verdict, "; ".join(part for part in (note, detail) if part)


def run(options):
    only = set(filter(None, options.only.split(",")))
    rows = [row for row in read_table() if not only or row[0] in only]
    waivers = read_waivers()
    started = time.time()

    # Every named test must pass on the unmutated copy, or a failure kills nothing
    base = pathlib.Path(options.build).resolve() / "base"
    copy_tree(base)
    tests = sorted({row[6] for row in rows if not row[6].startswith(PROOF_PREFIX)})
    seconds = {}
    if tests:
        code, log, timed_out = command(["make", "-s", "--no-print-directory", "test",
                                        f"ONLY={','.join(tests)}", f"JOBS={options.jobs}"],
                                       base, base / "test.log", options.timeout * len(tests))
        if code != 0 or timed_out:
            print(log)
            print("mutants: the unmutated copy fails its tests, no mutant was run")
            return 1
        for match in re.finditer(r"^PASS\s+(\S+)\s+[\d.]+ s\s+([\d.]+) s processor", log, re.M):
            seconds[match.group(1)] = float(match.group(2))

    # Proofs take longest, so they start first. The tested rows follow,
    # longest test on the unmutated copy first, so that the pool does not end
    # on one long top-level run.
    proofs = [row for row in rows if row[6].startswith(PROOF_PREFIX)]
    for tool in ("eqy", "yosys", "sby") if proofs else ():
        if shutil.which(tool) is None:
            print(f"mutants: {tool} not found, {len(proofs)} rows need it")
            return 1
    tested = sorted((row for row in rows if row not in proofs),
                    key=lambda row: -seconds.get(row[6], 0.0))
    ordered = proofs + tested

    results = {}
    with concurrent.futures.ThreadPoolExecutor(options.jobs) as pool:
        futures = {pool.submit(run_row, row, base, waivers, options): row for row in ordered}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            verdict, detail = future.result()
            results[row[0]] = verdict
            ident, klass, name, number, old, new, test = row
            print(f"{ident} {verdict:11s}{klass:9s}{name}:{number}  {old}  ->  {new}  [{test}]"
                  + (f"  ({detail})" if detail else ""), flush=True)

    counts = collections.Counter(results.values())
    failing = sum(count for verdict, count in counts.items() if verdict not in SETTLED)
    summary = ", ".join(f"{counts[verdict]} {verdict.lower()}" for verdict in sorted(counts))
    print(f"mutants: {len(rows)} rows, {summary}, {time.time() - started:.0f} s")
    if not rows:
        print("mutants: no row selected")
        return 1
    return 0 if failing == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    drawing = sub.add_parser("draw")
    drawing.add_argument("--count", type=int, default=30)
    drawing.add_argument("--seed", type=int, default=20261220)
    drawing.add_argument("--units", default="")
    drawing.add_argument("--class", dest="klass", choices=["control", "datapath"])
    drawing.add_argument("--since", help="draw only lines changed since this revision")
    running = sub.add_parser("run")
    running.add_argument("--only", default="")
    running.add_argument("--jobs", type=int, default=2)
    running.add_argument("--timeout", type=int, default=300)
    running.add_argument("--proof-timeout", type=int, default=900)
    running.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    following = sub.add_parser("follow")
    following.add_argument("--since", required=True)
    options = parser.parse_args()
    if options.command == "draw":
        draw(options.count, options.seed, set(filter(None, options.units.split(","))),
             options.klass, options.since)
        return 0
    if options.command == "follow":
        return follow(options.since)
    return run(options)


if __name__ == "__main__":
    sys.exit(main())

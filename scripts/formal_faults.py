#!/usr/bin/env python3
# =============================================================================
# formal_faults.py : planted faults that a proof must catch
# =============================================================================
"""Run the planted faults of a formal job and check that each one fails.

Each row edits one line of a copy of rtl/ and dv/formal/ under --build.
The copy runs twice with the job's own script: a bounded run of --depth
cycles, which must end with a counterexample, and the job's proof, which
must not pass. A row that expects a pass must instead pass both runs. It
marks an edit that the design makes harmless, so that the run reports when
that changes. A row whose line is not found is an error, so a moved line
fails the run rather than proving nothing.
"""
import argparse
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent

# job: [(name, file, line text, occurrence, new text, expected)]
FAULTS = {
    "zero_eng": [
        ("bank", "rtl/bdl_frf.sv", "bank_q <= '0;", 2, "bank_q <= bank_q;", "fail"),
        ("flight", "rtl/bdl_frf.sv", "flight_q <= '0;", 2, "flight_q <= flight_q;", "fail"),
        ("scalar", "rtl/bdl_scalar.sv", "scalar_q <= '0;", 2, "scalar_q <= scalar_q;", "fail"),
        ("sum", "rtl/bdl_scalar.sv", "sum_q        <= '0;", 2, "sum_q        <= sum_q;", "fail"),
        ("carry", "rtl/bdl_scalar.sv", "carry_q      <= '0;", 2, "carry_q      <= carry_q;",
         "fail"),
        ("masks", "rtl/bdl_scalar.sv", "masks_q        <= '0;", 2, "masks_q        <= masks_q;",
         "fail"),
        ("var_mask", "rtl/bdl_scalar.sv", "var_mask_q     <= '0;", 2,
         "var_mask_q     <= var_mask_q;", "fail"),
        # The bank drops its own record of products at the kill and writes
        # no response without one, so the proof holds without this rule.
        ("mul_rule", "dv/formal/bdl_zero_eng_env.sv", "assume (live_q);", 1, "assume (1'b1);",
         "pass"),
    ],
}


def plant(work, path, text, occurrence, new):
    """Replace the given occurrence of a whole line's text."""
    target = work / path
    lines = target.read_text().splitlines(keepends=True)
    seen = 0
    for index, line in enumerate(lines):
        if line.strip() == text:
            seen += 1
            if seen == occurrence:
                indent = line[:len(line) - len(line.lstrip())]
                lines[index] = indent + new + "\n"
                target.write_text("".join(lines))
                return index + 1
    raise SystemExit(f"formal_faults: occurrence {occurrence} of '{text}' not in {path}")


def job_config(work, job, mode, depth=None):
    """The job's script with its mode, and its depth if given, replaced."""
    config = (work / "dv" / "formal" / f"{job}.sby").read_text()
    config = re.sub(r"^mode .*$", f"mode {mode}", config, count=1, flags=re.M)
    if depth is not None:
        config = re.sub(r"^depth .*$", f"depth {depth}", config, count=1, flags=re.M)
    name = f"{job}_{mode}.sby"
    (work / "dv" / "formal" / name).write_text(config)
    return name


def run_sby(work, config, run, timeout):
    """Run one job; return status, counterexample length and seconds."""
    formal = work / "dv" / "formal"
    start = time.monotonic()
    process = subprocess.Popen(["sby", "-f", config, "-d", run], cwd=formal,
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               start_new_session=True)
    try:
        log, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return "TIMEOUT", None, timeout
    seconds = time.monotonic() - start
    (formal / f"{run}.log").write_text(log)
    found = re.search(r"DONE \((\w+)", log)
    status = found.group(1) if found else "ERROR"
    steps = re.findall(r"Checking assertions in step (\d+)", log)
    length = int(steps[-1]) + 1 if status == "FAIL" and steps else None
    return status, length, seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("job", choices=sorted(FAULTS))
    parser.add_argument("--only", help="comma-separated fault names")
    parser.add_argument("--depth", type=int, default=12)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--build", default=str(ROOT / "build" / "faults"))
    args = parser.parse_args()

    only = set(args.only.split(",")) if args.only else None
    build = pathlib.Path(args.build).resolve()
    expected = True
    for name, path, text, occurrence, new, outcome in FAULTS[args.job]:
        if only and name not in only:
            continue
        work = build / args.job / name
        shutil.rmtree(work, ignore_errors=True)
        shutil.copytree(ROOT / "rtl", work / "rtl")
        shutil.copytree(ROOT / "dv" / "formal", work / "dv" / "formal")
        line = plant(work, path, text, occurrence, new)

        bounded = job_config(work, args.job, "bmc", args.depth)
        bounded_status, length, seconds = run_sby(work, bounded, "bmc", args.timeout)
        cycles = f"{length} cycles" if length else "no trace"
        print(f"{name:10} {path}:{line}  bmc {args.depth}: {bounded_status} ({cycles}) "
              f"in {seconds:.0f} s")

        proved = job_config(work, args.job, "prove")
        proof_status, _, seconds = run_sby(work, proved, "prove", args.timeout)
        print(f"{'':10} {path}:{line}  prove: {proof_status} in {seconds:.0f} s")

        if outcome == "fail":
            met = bounded_status == "FAIL" and proof_status not in ("PASS", "ERROR", "TIMEOUT")
        else:
            met = bounded_status == "PASS" and proof_status == "PASS"
        print(f"{'':10} expected {outcome}: {'as expected' if met else 'NOT AS EXPECTED'}",
              flush=True)
        expected = expected and met

    verdict = "every row as expected" if expected else "a row not as expected"
    print(f"formal_faults: {args.job} {verdict}")
    return 0 if expected else 1


if __name__ == "__main__":
    sys.exit(main())

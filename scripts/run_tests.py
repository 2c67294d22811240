#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build and run the testbench list
# =============================================================================
"""Run every test of dv/tests.txt through `make sim-build` and `make sim-run`.

A line of the list is: name, file list, top module, then plusargs. A test
passes when its run exits 0 and prints its PASS line. Tests named in
dv/known_issues.txt are run and reported, but their failure does not fail the
suite. A known issue that passes is reported so that its entry can be removed.

With --verilator the images are built by `make vl-build`, and each test runs
by `make vl-run` from a random initial state whose seed is derived from the
test name and --init-seed. Builds and runs share --jobs workers, and the
tests of an image start as soon as it is built, those of --first ahead of
the others.
"""
import argparse
import collections
import concurrent.futures
import os
import pathlib
import subprocess
import sys
import threading
import time
import zlib


def read_list(path):
    tests = []
    for raw in pathlib.Path(path).read_text().splitlines():
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        if len(words) < 3:
            sys.exit(f"run_tests: malformed line in {path}: {raw!r}")
        tests.append((words[0], words[1], words[2], words[3:]))
    return tests


def read_known(path):
    known = {}
    if pathlib.Path(path).exists():
        for raw in pathlib.Path(path).read_text().splitlines():
            line = raw.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def make(target, variables, log, niceness=0):
    args = ["make", "-s", "--no-print-directory", target]
    if niceness:
        args = ["nice", "-n", str(niceness)] + args
    args += [f"{key}={value}" for key, value in variables.items()]
    with open(log, "w") as handle:
        started = time.time()
        process = subprocess.Popen(args, stdout=handle, stderr=subprocess.STDOUT)
        # Processor time of make and the processes it waited for, which the
        # wall time hides on a shared machine
        _, status, usage = os.wait4(process.pid, 0)
        process.returncode = os.waitstatus_to_exitcode(status)
        return process.returncode, time.time() - started, usage.ru_utime + usage.ru_stime


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests.txt")
    parser.add_argument("--known", default="dv/known_issues.txt")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--only", default="")
    parser.add_argument("--verilator", action="store_true")
    parser.add_argument("--init-seed", type=int, default=1)
    parser.add_argument("--skip", default="", help="test names left out of this run")
    parser.add_argument("--first", default="", help="test names started first, longest first")
    options = parser.parse_args()
    build_target, run_target = ("vl-build", "vl-run") if options.verilator else \
        ("sim-build", "sim-run")

    tests = read_list(options.list)
    first = [name for name in options.first.split(",") if name]
    # An unknown name changes only the order, so it is reported and the run goes on
    unknown = sorted(set(first) - {test[0] for test in tests})
    if unknown:
        print(f"run_tests: --first names no test of {options.list}: {' '.join(unknown)}")
    if options.only:
        wanted = set(options.only.split(","))
        tests = [test for test in tests if test[0] in wanted]
    if options.skip:
        unwanted = set(options.skip.split(","))
        tests = [test for test in tests if test[0] not in unwanted]
    known = read_known(options.known)
    queued = sorted(tests, key=lambda test: first.index(test[0]) if test[0] in first
                    else len(first))
    build = pathlib.Path(options.build)
    build.mkdir(parents=True, exist_ok=True)

    # Build each (file list, top) pair once. The image with the most tests is
    # built first in the pool of --jobs workers, with --jobs compile jobs, and
    # the others one after another on a side worker at a lower priority, so
    # that they take only the cores that the first build leaves idle. The
    # tests of an image join the pool as soon as it is built, so the tests of
    # the first image never wait behind the later builds.
    counts = collections.Counter((flist, top) for _, flist, top, _ in tests)
    images = sorted(counts, key=lambda image: (-counts[image], image))
    lock = threading.Lock()
    results = {}

    def build_one(image, leading):
        flist, top = image
        obj = build / (pathlib.Path(flist).parent.name + "_" + top)
        variables = {"TEST_F": flist, "TEST_TOP": top, "TEST_OBJ": obj}
        if options.verilator:
            variables["VL_JOBS"] = options.jobs if leading else 1
        code, seconds, processor = make(build_target, variables, obj.with_suffix(".build.log"),
                                        0 if leading else 10)
        return obj, code, seconds, processor

    def run_one(test, obj):
        name, flist, top, plusargs = test
        log = build / f"{name}.log"
        variables = {"TEST_F": flist, "TEST_TOP": top, "TEST_OBJ": obj,
                     "TEST_ARGS": " ".join(plusargs)}
        if options.verilator:
            variables["INIT_SEED"] = 1 + zlib.crc32(f"{name}:{options.init_seed}".encode()) % 0x7ffffffe
            variables["COV_FILE"] = build / f"{name}.dat"
        code, seconds, processor = make(run_target, variables, log)
        text = log.read_text(errors="replace")
        passed = code == 0 and any(line.startswith("PASS ") for line in text.splitlines())
        return passed, seconds, processor

    def verdict(ok):
        return "BUILD-FAIL" if ok is None else ("PASS" if ok else "FAIL")

    with concurrent.futures.ThreadPoolExecutor(options.jobs) as pool, \
            concurrent.futures.ThreadPoolExecutor(1) as side:
        # The build's own worker queues the tests before its future completes,
        # so every test is queued once the builds are done
        def build_and_queue(image, leading):
            obj, code, seconds, processor = build_one(image, leading)
            print(f"{'built' if code == 0 else 'BUILD-FAIL':10s} {obj.name:32s} {seconds:7.1f} s"
                  f"  {processor:7.1f} s processor", flush=True)
            for test in queued:
                if (test[1], test[2]) != image:
                    continue
                if code == 0:
                    future = pool.submit(run_one, test, obj)
                else:
                    (build / f"{test[0]}.log").write_text(
                        f"build failed, see {obj.with_suffix('.build.log')}\n")
                    future = concurrent.futures.Future()
                    future.set_result((None, 0.0, 0.0))
                with lock:
                    results[test[0]] = future

        builds = [(pool if number == 0 else side).submit(build_and_queue, image, number == 0)
                  for number, image in enumerate(images)]
        for future in builds:
            future.result()

        passed = failed = known_failed = 0
        for name, *_ in tests:
            ok, seconds, processor = results[name].result()
            times = f"{seconds:7.1f} s  {processor:7.1f} s processor"
            if name in known:
                tag = "KNOWN-PASS" if ok else "KNOWN-FAIL"
                known_failed += 0 if ok else 1
                passed += 1 if ok else 0
                print(f"{tag:10s} {name:32s} {times}  ({known[name]})")
                continue
            print(f"{verdict(ok):10s} {name:32s} {times}")
            passed += 1 if ok else 0
            failed += 0 if ok else 1
            if not ok:
                print(f"           log: {build / (name + '.log')}")

    if not tests:
        print("run_tests: no test selected")
        return 1
    print(f"known issues failing as listed: {known_failed}")
    print(f"test: {passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Runs the decoder's mutant table, each fault in its own copy of the tree under build/ldpc_mutants."""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
from draw import ROOT, UNITS, read_table  # noqa: E402

WORK = os.path.join(ROOT, "build", "ldpc_mutants")
MAX_WAIVERS = 2
MAX_JOBS = 3

# Every copy holds the build entry points and the decoder's RTL, models and RAM models
COMMON = ["Makefile", "tools", "rtl/ldpc", "dv/scripts", "dv/known_failures.txt",
          "dv/ldpc/ldpc.mk", "dv/ldpc/formal/formal.mk", "dv/ldpc/ram", "dv/ldpc/model"]

# Per catching test: its own folders beyond the common ones, and the simulation binary of the
# first configuration it runs. That binary is built before the test, so a build failure is never
# taken for a kill. The test builds its other configurations itself, and only as long as none has
# failed, which saves most of the build time of a killed row.
CORE_TEST = (["dv/ldpc/core", "doc/ldpc"], "build/ldpc_core/model/tb")
INPUT_TEST = (["dv/ldpc/input"], "build/ldpc_input/cores2/tb")
TESTS = {
    "ldpc_datapath_schedule": (["dv/ldpc/datapath"], "build/ldpc_datapath/datapath/tb"),
    "ldpc_datapath_shifter": (["dv/ldpc/datapath"], "build/ldpc_datapath/shifter/tb"),
    "ldpc_datapath_cn": (["dv/ldpc/datapath"], "build/ldpc_datapath/cn/tb"),
    "ldpc_datapath_app_mem": (["dv/ldpc/datapath"], "build/ldpc_datapath/app_mem/tb"),
    "ldpc_datapath_ram": (["dv/ldpc/datapath"], "build/ldpc_datapath/ram_32x100/tb"),
    "ldpc_units_regs": (["dv/ldpc/units"], "build/ldpc_units/regs_1/tb"),
    "ldpc_units_dispatch": (["dv/ldpc/units"], "build/ldpc_units/dispatch_1/tb"),
    "ldpc_units_output": (["dv/ldpc/units"], "build/ldpc_units/output_1x{LDPC_UNITS_READ_ROWS}/tb"),
    "ldpc_mutants_output_one_row": (["dv/ldpc/units", "dv/ldpc/mutants/test.mk"],
                                    "build/ldpc_units/output_2x1/tb"),
    "ldpc_core_random": CORE_TEST,
    "ldpc_core_flush": CORE_TEST,
    "ldpc_input_errors": INPUT_TEST,
    "ldpc_input_flush": INPUT_TEST,
}

# A planted fault often leaves a signal unused, and lint is not the catching test, so the copies
# build with lint warnings as warnings. Unoptimized C++ builds several times faster, and the unit
# simulations are short.
MAKE_VARIABLES = ["VERILATOR=verilator -Wno-fatal"]
UNOPTIMIZED = ["OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O0"]

# These simulations run longer than their builds, so they keep the optimized C++. Optimized, the
# check-node test builds and runs in 80 s, against 210 s without.
OPTIMIZED = {"ldpc_datapath_cn", "ldpc_core_random", "ldpc_core_flush", "ldpc_input_errors",
             "ldpc_input_flush"}

# What a failed check, a failed assertion or a cycle watchdog prints. A failed test without one
# of these (a crash, a model that does not settle) is an error, not a kill.
CHECK_FAILED = re.compile(
    r"^FAIL\b|^ERROR\b|Assertion failed|watchdog|%(Error|Fatal): \S+\.sv:\d+: ", re.M)
NOT_A_CHECK = re.compile(
    r"didn't converge|Segmentation fault|core dumped|Traceback|cannot open|No such file")
BUILD_FAILED = re.compile(r"^make(\[\d+\])?: \*\*\*|Exiting due to", re.M)

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


def make_tree(target, test, revision):
    if os.path.exists(target):
        shutil.rmtree(target)
    os.makedirs(target)

    # A committed tree, read with git archive
    if revision:
        archive = subprocess.run(["git", "-C", ROOT, "archive", revision, "--"]
                                 + COMMON + TESTS[test][0], check=True, capture_output=True).stdout
        subprocess.run(["tar", "-x", "-C", target], input=archive, check=True)
        return

    ignore = shutil.ignore_patterns("__pycache__", "*.pyc")
    for entry in COMMON + TESTS[test][0]:
        source = os.path.join(ROOT, entry)
        if not os.path.exists(source):
            raise FileNotFoundError(entry)
        destination = os.path.join(target, entry)
        os.makedirs(os.path.dirname(destination), exist_ok=True)
        if os.path.isdir(source):
            shutil.copytree(source, destination, ignore=ignore)
        else:
            shutil.copy2(source, destination)


def run(command, cwd, log, timeout):
    """Runs command in its own process group. Returns its exit status, or None on a time-out."""
    with open(log, "a") as handle:
        handle.write("$ %s\n" % " ".join(command))
        handle.flush()
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            handle.write("wall-clock time-out after %d s\n" % timeout)
            return None


def make_value(target, name):
    """A variable of the copy's makefiles."""
    result = subprocess.run(["make", "--no-print-directory", "-s", "--eval",
                             "print-value: ; @echo $(%s)" % name, "print-value"],
                            cwd=target, capture_output=True, text=True)
    return result.stdout.strip() if result.returncode == 0 else ""


def build_and_test(target, test, args):
    """Builds and runs one test in a prepared copy: pass, fail, no-build, time-out or error."""
    log = os.path.join(target, "mutant.log")
    make = ["make", "--no-print-directory", "PYTHON=" + sys.executable] + MAKE_VARIABLES
    if test not in OPTIMIZED:
        make += UNOPTIMIZED
    first = re.sub(r"\{(\w+)\}", lambda match: make_value(target, match.group(1)), TESTS[test][1])

    os.makedirs(os.path.join(target, os.path.dirname(os.path.dirname(first))), exist_ok=True)
    status = run(make + [first], target, log, args.build_timeout)
    if status is None:
        return "time-out"
    if status != 0 or not os.path.isfile(os.path.join(target, first)):
        return "no-build"

    status = run(make + ["test-" + test], target, log, args.build_timeout + args.run_timeout)
    if status is None:
        return "time-out"
    test_log = os.path.join(target, "build", "logs", test + ".log")
    result_file = os.path.join(target, "build", "results", test)
    text = ""
    if os.path.isfile(test_log):
        with open(test_log, errors="replace") as source:
            text = source.read()
        with open(log, "a") as handle:
            handle.write(text)
    if status != 0 or not os.path.isfile(result_file):
        return "error"
    with open(result_file) as handle:
        result = handle.read().strip()

    # A known failure would hide the fault either way
    if result == "PASS":
        return "pass"
    if result == "FAIL":
        if BUILD_FAILED.search(text):
            return "no-build"
        if CHECK_FAILED.search(text) and not NOT_A_CHECK.search(text):
            return "fail"
        with open(log, "a") as handle:
            handle.write("the test failed without a failed check or watchdog in its log\n")
    return "error"


def tidy(target):
    """Drops the simulator objects and keeps the logs."""
    build = os.path.join(target, "build")
    for unit in os.listdir(build) if os.path.isdir(build) else []:
        path = os.path.join(build, unit)
        if unit not in ("logs", "results") and os.path.isdir(path):
            shutil.rmtree(path)


def reference(test, args):
    start = time.time()
    target = os.path.join(WORK, "reference", test)
    make_tree(target, test, args.revision)
    outcome = build_and_test(target, test, args)
    if not args.keep:
        tidy(target)
    say("reference %-24s %-9s %5.0f s" % (test, outcome, time.time() - start))
    return outcome


def anchor(lines, row):
    """Index of the row's line in the copy, re-anchored by its old text when it moved, or None."""
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number - 1
    matches = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
    if len(matches) == 1:
        return matches[0]
    return None


def mutant(row, args):
    start = time.time()
    target = os.path.join(WORK, row["id"])
    make_tree(target, row["test"], args.revision)

    # The old text is checked in the copy, which is what gets built
    copy = os.path.join(target, row["file"])
    lines = []
    if os.path.isfile(copy):
        with open(copy) as handle:
            lines = handle.read().split("\n")
    index = anchor(lines, row)
    if index is None:
        return {"result": "gone", "seconds": time.time() - start, "line": ""}
    line = lines[index]
    lines[index] = line[:len(line) - len(line.lstrip())] + row["new"]
    with open(copy, "w") as handle:
        handle.write("\n".join(lines))

    outcome = build_and_test(target, row["test"], args)
    if not args.keep:
        tidy(target)
    result = {"fail": "killed", "pass": "survived"}.get(outcome, outcome)
    seconds = time.time() - start
    say("%-4s %-9s %5.0f s" % (row["id"], result, seconds))
    return {"result": result, "seconds": seconds, "line": str(index + 1)}


def proof(row, args):
    """Runs the row's equivalence proof in the working tree, which copies the mutant itself."""
    start = time.time()
    target = os.path.join(WORK, row["id"])
    if os.path.exists(target):
        shutil.rmtree(target)
    os.makedirs(target)
    log = os.path.join(target, "mutant.log")
    make = ["make", "--no-print-directory", "PYTHON=" + sys.executable, row["proof"].strip()]
    status = run(make, ROOT, log, args.build_timeout)
    result = "time-out" if status is None else ("proved" if status == 0 else "unproved")
    seconds = time.time() - start
    say("%-4s %-9s %5.0f s" % (row["id"], result, seconds))
    return {"result": result, "seconds": seconds, "line": row["line"]}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", action="append", choices=list(UNITS),
                        help="run only the rows of this unit (repeatable)")
    parser.add_argument("--id", action="append", help="run only this row (repeatable)")
    parser.add_argument("--jobs", type=int, default=MAX_JOBS)
    parser.add_argument("--build-timeout", type=int, default=1200)
    parser.add_argument("--run-timeout", type=int, default=600)
    parser.add_argument("--keep", action="store_true", help="keep the simulator objects")
    parser.add_argument("--revision", help="copy this commit instead of the working tree")
    args = parser.parse_args()
    if not 1 <= args.jobs <= MAX_JOBS:
        sys.exit("error: --jobs must be 1 to %d" % MAX_JOBS)

    rows = read_table()
    if not rows:
        sys.exit("error: the mutant table is empty or missing")
    waived = [row for row in rows if row["waiver"].strip()]
    if len(waived) > MAX_WAIVERS:
        sys.exit("error: %d waived rows, at most %d are allowed" % (len(waived), MAX_WAIVERS))
    for row in rows:
        if row["test"] not in TESTS:
            sys.exit("error: row %s names test %s, which the runner does not know"
                     % (row["id"], row["test"]))
    selected = [row for row in rows
                if (not args.unit or row["unit"] in args.unit) and (not args.id or row["id"] in args.id)]
    if not selected:
        sys.exit("error: no row selected")
    os.makedirs(WORK, exist_ok=True)
    print("tree: %s" % (args.revision or "working tree"))

    # The references go first in the same pool, so no row waits for a barrier. A row counts only
    # when its test passed on the unchanged copy.
    proved_rows = [row for row in selected if row["proof"].strip()]
    simulated_rows = [row for row in selected if not row["proof"].strip()]
    tests = sorted({row["test"] for row in simulated_rows})
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        reference_jobs = {test: pool.submit(reference, test, args) for test in tests}
        row_jobs = {row["id"]: pool.submit(proof if row["proof"].strip() else mutant, row, args)
                    for row in proved_rows + simulated_rows}
        references = {test: job.result() for test, job in reference_jobs.items()}
        outcomes = {name: job.result() for name, job in row_jobs.items()}
    for row in simulated_rows:
        if references[row["test"]] != "pass":
            outcomes[row["id"]]["result"] = "no-reference"

    passed = 0
    failed = 0
    lines = []
    print()
    print("%-4s %-8s %-8s %-36s %-20s %-28s %-12s %6s" % (
        "id", "unit", "class", "file:line", "operator", "test", "result", "time"))
    for row in selected:
        outcome = outcomes[row["id"]]
        result = outcome["result"]
        if result == "survived" and row["waiver"].strip():
            result = "waived"
        if result in ("killed", "waived", "proved"):
            passed += 1
        else:
            failed += 1
        place = "%s:%s" % (os.path.basename(row["file"]), row["line"])
        if outcome["line"] and outcome["line"] != row["line"]:
            place += "->" + outcome["line"]
        print("%-4s %-8s %-8s %-36s %-20s %-28s %-12s %5.0f s" % (
            row["id"], row["unit"], row["class"], place, row["operator"], row["test"], result,
            outcome["seconds"]))
        lines.append("\t".join([row["id"], row["unit"], row["test"], result, outcome["line"],
                                "%.0f" % outcome["seconds"]]))

    for row in selected:
        outcome = outcomes[row["id"]]
        if outcome["line"] and outcome["line"] != row["line"]:
            print("moved %s: line %s is now line %s" % (row["id"], row["line"], outcome["line"]))
        if row["waiver"].strip():
            print("waiver %s: %s" % (row["id"], row["waiver"].strip()))
        if row["proof"].strip():
            print("proof %s: make %s" % (row["id"], row["proof"].strip()))

    name = "results.tsv" if not (args.unit or args.id) else "results_%s.tsv" % "_".join(
        args.unit or args.id)
    with open(os.path.join(WORK, name), "w") as handle:
        handle.write("id\tunit\ttest\tresult\tline\tseconds\n")
        handle.write("\n".join(lines) + "\n")

    print("%d passed, %d failed" % (passed, failed))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()

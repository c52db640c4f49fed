#!/usr/bin/env python3
"""Runs the mutant table, each fault in its own copy of the tree under build/mutants."""

import argparse
import concurrent.futures
import os
import shutil
import signal
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from draw import ROOT, UNITS, read_table  # noqa: E402

WORK = os.path.join(ROOT, "build", "mutants")
RESULTS = os.path.join(WORK, "results.tsv")
MAX_WAIVERS = 2
MAX_JOBS = 2

# Simulation binary of every catching test, as its test.mk names it
BINARY = {
    "jobs_regs": "build/jobs/regs_8_1024/tb",
    "jobs_chan": "build/jobs/chan/tb",
    "qr_unit": "build/qr/unit/tb",
    "qr_rsqrt": "build/qr/rsqrt/tb",
    "vecpath_store": "build/vecpath/store/tb",
    "vecpath_rotate": "build/vecpath/rotate/tb",
    "vecpath_dispatch": "build/vecpath/dispatch8/tb",
    "vecpath_outbuf": "build/vecpath/outbuf/tb",
    "core_required": "build/core/core/tb",
    "core_random": "build/core/core/tb",
    "core_child_order": "build/core/child_order/tb",
    "merge_unit": "build/merge/unit/tb",
    "merge_root": "build/merge/root/tb",
    "backend_dense": "build/backend/obj/Vtb_backend",
}

# A planted fault often leaves a signal unused, and lint is not the catching test, so the copies
# build with lint warnings as warnings. Unoptimized C++ builds about four times faster here and the
# unit simulations are short.
MAKE_VARIABLES = [
    "VERILATOR=verilator -Wno-fatal",
    "OPT_FAST=-O0",
    "OPT_SLOW=-O0",
    "OPT_GLOBAL=-O0",
]

COPIED = ["Makefile", "tools", "rtl", "sw", "dv/scripts", "dv/model", "dv/known_failures.txt",
          "dv/ldpc/ldpc.mk", "dv/ldpc/formal/formal.mk"]


def test_dir(test):
    return "dv/" + test.split("_")[0]


def make_tree(target, test, revision):
    if os.path.exists(target):
        shutil.rmtree(target)
    os.makedirs(target)
    entries = COPIED + [test_dir(test)]

    # A committed tree, read with git archive
    if revision:
        archive = subprocess.run(["git", "-C", ROOT, "archive", revision, "--"] + entries,
                                 check=True, capture_output=True).stdout
        subprocess.run(["tar", "-x", "-C", target], input=archive, check=True)
        os.makedirs(os.path.join(target, "build", test.split("_")[0]), exist_ok=True)
        return

    ignore = shutil.ignore_patterns("__pycache__", "*.pyc")
    for entry in entries:
        source = os.path.join(ROOT, entry)
        if not os.path.exists(source):
            raise FileNotFoundError(entry)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(target, entry), ignore=ignore)
        else:
            os.makedirs(os.path.dirname(os.path.join(target, entry)), exist_ok=True)
            shutil.copy2(source, os.path.join(target, entry))

    # Some simulator build rules expect their unit folder to exist already
    os.makedirs(os.path.join(target, "build", test.split("_")[0]), exist_ok=True)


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


def build_and_test(target, test, args):
    """Builds and runs one test in a prepared copy: pass, fail, no-build, time-out or error."""
    log = os.path.join(target, "mutant.log")
    make = ["make", "--no-print-directory", "PYTHON=" + sys.executable] + MAKE_VARIABLES

    status = run(make + [BINARY[test]], target, log, args.build_timeout)
    if status is None:
        return "time-out"
    if status != 0 or not os.path.isfile(os.path.join(target, BINARY[test])):
        return "no-build"

    result_file = os.path.join(target, "build", "results", test)
    status = run(make + ["test-" + test], target, log, args.run_timeout)
    if status is None:
        return "time-out"
    test_log = os.path.join(target, "build", "logs", test + ".log")
    if os.path.isfile(test_log):
        with open(test_log) as source, open(log, "a") as handle:
            handle.write(source.read())
    if status != 0 or not os.path.isfile(result_file):
        return "error"
    with open(result_file) as handle:
        result = handle.read().strip()

    # A known failure would hide the fault either way
    if result == "PASS":
        return "pass"
    if result == "FAIL":
        return "fail"
    return "error"


def tidy(target):
    """Drops the simulator objects and keeps the logs."""
    build = os.path.join(target, "build")
    for unit in os.listdir(build) if os.path.isdir(build) else []:
        path = os.path.join(build, unit)
        if unit not in ("logs", "results") and os.path.isdir(path):
            shutil.rmtree(path)


def reference(test, args):
    target = os.path.join(WORK, "reference", test)
    start = time.time()
    make_tree(target, test, args.revision)
    outcome = build_and_test(target, test, args)
    if not args.keep:
        tidy(target)
    return outcome, time.time() - start


def mutant(row, args):
    start = time.time()
    target = os.path.join(WORK, row["id"])
    make_tree(target, row["test"], args.revision)

    # The old text is checked in the copy, which is what gets built
    copy = os.path.join(target, row["file"])
    number = int(row["line"])
    lines = []
    if os.path.isfile(copy):
        with open(copy) as handle:
            lines = handle.read().split("\n")
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return "gone", time.time() - start
    line = lines[number - 1]
    lines[number - 1] = line[:len(line) - len(line.lstrip())] + row["new"]
    with open(copy, "w") as handle:
        handle.write("\n".join(lines))

    outcome = build_and_test(target, row["test"], args)
    if not args.keep:
        tidy(target)
    verdict = {"fail": "killed", "pass": "survived"}.get(outcome, outcome)
    return verdict, time.time() - start


def proof(row, args):
    """Runs the equivalence proof that the row names, in the working tree. The proof copies the
    mutant into build/ itself and never edits rtl/."""
    start = time.time()
    target = os.path.join(WORK, row["id"])
    if os.path.exists(target):
        shutil.rmtree(target)
    os.makedirs(target)
    log = os.path.join(target, "mutant.log")
    make = ["make", "--no-print-directory", "PYTHON=" + sys.executable, row["proof"].strip()]
    status = run(make, ROOT, log, args.build_timeout)
    if status is None:
        return "time-out", time.time() - start
    return ("proved" if status == 0 else "unproved"), time.time() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", action="append", choices=list(UNITS),
                        help="run only the rows of this unit (repeatable)")
    parser.add_argument("--id", action="append", help="run only this row (repeatable)")
    parser.add_argument("--jobs", type=int, default=MAX_JOBS)
    parser.add_argument("--build-timeout", type=int, default=1800)
    parser.add_argument("--run-timeout", type=int, default=900)
    parser.add_argument("--keep", action="store_true", help="keep the simulator objects")
    parser.add_argument("--revision", help="copy this commit instead of the working tree")
    parser.add_argument("--no-proofs", action="store_true",
                        help="list the rows that a proof counts instead of running their proofs")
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
        if row["test"] not in BINARY:
            sys.exit("error: row %s names test %s, which the runner does not know"
                     % (row["id"], row["test"]))
    selected = [row for row in rows
                if (not args.unit or row["unit"] in args.unit) and (not args.id or row["id"] in args.id)]
    if not selected:
        sys.exit("error: no row selected")
    os.makedirs(WORK, exist_ok=True)

    print("tree: %s" % (args.revision or "working tree"))

    # A row with a proof is counted by its proof, the others by their catching test
    proved_rows = [row for row in selected if row["proof"].strip()]
    simulated_rows = [row for row in selected if not row["proof"].strip()]

    # Every catching test must pass on an unchanged copy first
    tests = sorted({row["test"] for row in simulated_rows})
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        references = dict(zip(tests, pool.map(lambda test: reference(test, args), tests)))
    for test in tests:
        print("reference %-18s %-9s %5.0f s" % (test, references[test][0], references[test][1]))

    runnable = [row for row in simulated_rows if references[row["test"]][0] == "pass"]
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        outcomes = dict(zip([row["id"] for row in runnable],
                            pool.map(lambda row: mutant(row, args), runnable)))
    # The proofs take about an hour each on this machine, so the regression leaves them to their
    # own targets. Such a row is listed as not run and counts neither way.
    if args.no_proofs:
        for row in proved_rows:
            outcomes[row["id"]] = ("not-run", 0.0)
    else:
        for row in proved_rows:
            outcomes[row["id"]] = proof(row, args)

    failed = 0
    lines = []
    print()
    print("%-4s %-8s %-9s %-20s %-17s %-10s %6s" % ("id", "unit", "class", "operator", "test",
                                                    "result", "time"))
    for row in selected:
        result, seconds = outcomes.get(row["id"], ("no-reference", 0.0))
        if result == "survived" and row["waiver"].strip():
            result = "waived"
        if result not in ("killed", "waived", "proved", "not-run"):
            failed += 1
        print("%-4s %-8s %-9s %-20s %-17s %-10s %5.0f s" % (
            row["id"], row["unit"], row["class"], row["operator"], row["test"], result, seconds))
        lines.append("\t".join([row["id"], row["unit"], row["test"], result, "%.0f" % seconds]))

    for row in selected:
        if row["waiver"].strip():
            print("waiver %s: %s" % (row["id"], row["waiver"].strip()))

    name = RESULTS if not (args.unit or args.id) else os.path.join(
        WORK, "results_%s.tsv" % "_".join(args.unit or args.id))
    with open(name, "w") as handle:
        handle.write("id\tunit\ttest\tresult\tseconds\n")
        handle.write("\n".join(lines) + "\n")

    for row in proved_rows:
        print("proof %s: make %s" % (row["id"], row["proof"].strip()))

    results = [line.split("\t")[3] for line in lines]
    counted = sum(1 for result in results if result in ("killed", "waived", "proved"))
    not_run = results.count("not-run")
    print("%d of %d rows killed, waived or proved equivalent, %d not" % (counted, len(lines),
                                                                         failed))
    if not_run:
        print("%d proof rows not run here, see the proof lines above" % not_run)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()

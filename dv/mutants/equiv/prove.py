#!/usr/bin/env python3
"""Proves a column-step mutant row equivalent to the original step, from reset, with Yosys and sby.

equiv_make joins the original and the mutant copy. Every signal whose name matches is read from
the original copy by both, and an assertion compares the two drivers. The signals that the row's
configuration lists stay apart in the two copies. sby then proves every assertion by k-induction
from reset, with the configured depth, for every step instance K.
"""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, ".."))
from draw import ROOT, read_table  # noqa: E402
from sby_session import run_sby  # noqa: E402

STEP_FILE = "rtl/lsd_qr_step.sv"
PACKAGES = ["rtl/lsd_pkg.sv", "rtl/lsd_qr_pkg.sv", "rtl/lsd_qr_mul.sv"]
ENV = "dv/mutants/equiv/lsd_qr_step_env.sv"
STEPS = range(4)

# Both copies in one design. Asynchronous resets become synchronous, which the step does not
# notice because the environment holds the reset for a whole cycle. The enables are unmapped so
# every register holds through a mux that the join can point at the original copy.
JOIN = """\
read_slang {packages} {gold_step} {env} {gate_step} {gate_env} --top lsd_qr_step_env \
--top lsd_qr_step_env_mutant -G K={k}
proc
memory -nomap
memory_map
opt_clean
async2sync
opt -keepdc -fast
dffunmap
select -write {wires} w:*
equiv_make -blacklist {unmatched} lsd_qr_step_env lsd_qr_step_env_mutant joined
hierarchy -top joined
opt_clean
techmap -map {map} t:$equiv
opt_clean
select -assert-none t:$equiv
chformal -assert -skip 1
write_rtlil {design}
"""

# The first cycle holds the reset, so the assertions start in the second
SBY = """\
[options]
mode prove
depth {depth}

[engines]
smtbmc bitwuzla

[script]
read_rtlil joined.il
prep -top joined

[files]
{design}
"""


def read_config(row, path=None):
    path = path or os.path.join(HERE, row + ".cfg")
    if not os.path.isfile(path):
        sys.exit("error: %s has no proof configuration" % row)
    depth = None
    unmatched = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            if fields[0] == "depth" and len(fields) == 2:
                depth = int(fields[1])
            elif fields[0] == "unmatched" and len(fields) >= 2:
                steps = [int(k) for k in fields[2:]] or list(STEPS)
                unmatched.append((fields[1], steps))
            else:
                sys.exit("error: %s: cannot read '%s'" % (path, line.strip()))
    if depth is None:
        sys.exit("error: %s gives no depth" % path)
    return depth, unmatched


def rename(source, target, pairs):
    with open(source) as handle:
        text = handle.read()
    for old, new in pairs:
        text, count = re.subn(r"\b%s\b" % re.escape(old), new, text)
        if count == 0:
            sys.exit("error: %s does not name %s" % (source, old))
    with open(target, "w") as handle:
        handle.write(text)


def yosys(script, path, log):
    with open(path, "w") as handle:
        handle.write(script)
    with open(log, "w") as handle:
        return subprocess.run(["yosys", "-q", "-l", log, path], stdout=subprocess.DEVNULL,
                              stderr=handle).returncode == 0


def prove_step(work, k, depth, unmatched, gate_step, gate_env, timeout):
    """Returns 'equivalent' or the reason the proof did not close."""
    folder = os.path.join(work, "k%d" % k)
    os.makedirs(folder)
    design = os.path.join(folder, "joined.il")
    wires = os.path.join(folder, "wires.txt")
    blacklist = os.path.join(folder, "unmatched.txt")
    listed = [name for name, steps in unmatched if k in steps]
    with open(blacklist, "w") as handle:
        handle.write("".join(name + "\n" for name in listed))

    ok = yosys(JOIN.format(
        packages=" ".join(os.path.join(ROOT, p) for p in PACKAGES),
        gold_step=os.path.join(ROOT, STEP_FILE), env=os.path.join(ROOT, ENV),
        gate_step=gate_step, gate_env=gate_env, k=k, wires=wires, unmatched=blacklist,
        map=os.path.join(HERE, "equiv_assert.v"), design=design),
        os.path.join(folder, "join.ys"), os.path.join(folder, "join.log"))
    if not ok:
        return "error in the joined netlist"

    # Every unmatched signal must exist, so a renamed signal stops the proof
    with open(wires) as handle:
        names = {line.strip().split("/", 1)[1] for line in handle
                 if line.startswith("lsd_qr_step_env/")}
    for name in listed:
        if name not in names:
            return "unmatched signal %s not found" % name

    with open(os.path.join(folder, "joined.sby"), "w") as handle:
        handle.write(SBY.format(depth=depth, design=design))
    log = os.path.join(folder, "sby.log")
    code = run_sby("joined.sby", folder, timeout, log)
    if code is None:
        return "time-out"
    with open(log) as handle:
        output = handle.read()
    if code == 0 and "DONE (PASS" in output:
        return "equivalent"
    if "DONE (FAIL" in output:
        return "not equivalent, see %s" % log
    return "not proved, see %s" % log


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("row", help="table row, such as m06")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per step instance")
    parser.add_argument("--config", help="proof configuration instead of <row>.cfg")
    parser.add_argument("--steps", type=int, nargs="+", choices=list(STEPS),
                        help="prove only these step instances")
    parser.add_argument("--jobs", type=int, default=2, choices=[1, 2],
                        help="step instances proved at once")
    parser.add_argument("--work", help="work folder instead of build/mutants/equiv/<row>")
    args = parser.parse_args()

    rows = [row for row in read_table() if row["id"] == args.row]
    if len(rows) != 1 or rows[0]["file"] != STEP_FILE:
        sys.exit("error: row %s is not a row of %s" % (args.row, STEP_FILE))
    depth, unmatched = read_config(args.row, args.config)

    # sby runs in the step's own folder, so every path it is given must be absolute
    work = os.path.abspath(args.work or os.path.join(ROOT, "build", "mutants", "equiv", args.row))
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)

    # The mutant copy, its module renamed so both copies load side by side
    mutant = os.path.join(work, "lsd_qr_step.sv")
    subprocess.run([sys.executable, os.path.join(HERE, "make_mutant.py"), args.row, mutant],
                   check=True)
    gate_step = os.path.join(work, "lsd_qr_step_mutant.sv")
    rename(mutant, gate_step, [("lsd_qr_step", "lsd_qr_step_mutant")])
    gate_env = os.path.join(work, "lsd_qr_step_env_mutant.sv")
    rename(os.path.join(ROOT, ENV), gate_env, [("lsd_qr_step_env", "lsd_qr_step_env_mutant"),
                                                ("lsd_qr_step", "lsd_qr_step_mutant")])

    def run(k):
        start = time.time()
        outcome = prove_step(work, k, depth, unmatched, gate_step, gate_env, args.timeout)
        print("%s step K=%d: %s, induction depth %d, %.0f s" % (args.row, k, outcome, depth,
                                                              time.time() - start), flush=True)
        return outcome

    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        outcomes = list(pool.map(run, args.steps or STEPS))
    failed = sum(1 for outcome in outcomes if outcome != "equivalent")
    print("%s: %s" % (args.row, "proved equivalent" if not failed else "not proved"))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()

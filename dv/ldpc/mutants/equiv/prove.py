#!/usr/bin/env python3
"""Proves a mutant row equivalent to the RTL with its miter in equiv/<id>.sv."""

import argparse
import os
import re
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))
from draw import ROOT, read_table  # noqa: E402
from run import anchor  # noqa: E402
sys.path.insert(0, os.path.join(ROOT, "dv", "mutants", "equiv"))
from sby_session import run_sby  # noqa: E402

PACKAGE = os.path.join(ROOT, "rtl", "ldpc", "lsd_ldpc_pkg.sv")
# The miter reads this define to drop its assumptions
FREE = "LSD_LDPC_MITER_FREE"
# Each $equiv cell of a joined design becomes an assertion, as in the detector's proofs
EQUIV_ASSERT = os.path.join(ROOT, "dv", "mutants", "equiv", "equiv_assert.v")

# Both copies, each in its environment, joined by signal name. Every matched signal is read from
# the original copy by both, and an assertion compares its two drivers. Asynchronous resets become
# synchronous, which the copies do not notice because the environment holds the reset for the
# whole first cycle, and the assertions start in the second.
JOIN = """\
read_slang {sources} --top {env} --top {env}_mutant --unroll-limit=100000
proc
memory -nomap
memory_map
opt_clean
async2sync
opt -keepdc -fast
dffunmap
select -write {wires} w:*
equiv_make -blacklist {blacklist} {env} {env}_mutant joined
hierarchy -top joined
opt_clean
techmap -map {equiv_assert} t:$equiv
opt_clean
select -assert-none t:$equiv
chformal -assert -skip 1
write_rtlil {design}
"""

JOINED_SBY = """\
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


def sby_file(path, row, sources, free):
    top = "lsd_ldpc_%s_miter" % row["id"]
    define = " -D %s" % FREE if free else ""
    with open(path, "w") as handle:
        handle.write("[options]\nmode prove\ndepth 2\n\n")
        handle.write("[engines]\nsmtbmc bitwuzla\n\n")
        handle.write("[script]\nplugin -i slang\n")
        handle.write("read_slang%s %s --top %s\n" % (
            define, " ".join(os.path.basename(s) for s in sources), top))
        handle.write("prep -top %s\n\n" % top)
        handle.write("[files]\n" + "\n".join(sources) + "\n")


def sby(work, name, timeout):
    """Runs one proof and returns PASS, FAIL or the reason it gave neither."""
    log = os.path.join(work, name + ".log")
    if run_sby(name + ".sby", work, timeout, log) is None:
        return "time-out"
    with open(log) as handle:
        text = handle.read()
    status = re.findall(r"DONE \((PASS|FAIL|UNKNOWN|ERROR|TIMEOUT)", text)
    return status[-1] if status else "no status"


def mutant_text(row, renames):
    """The row's file with the fault and with its modules renamed."""
    with open(os.path.join(ROOT, row["file"])) as handle:
        lines = handle.read().split("\n")
    index = anchor(lines, row)
    if index is None:
        sys.exit("error: the old text of %s is gone from %s" % (row["id"], row["file"]))
    line = lines[index]
    lines[index] = line[:len(line) - len(line.lstrip())] + row["new"]
    return rename("\n".join(lines), row["file"], renames)


def rename(text, name, renames):
    for old, new in renames:
        end = r"\b" if re.match(r"\w", old[-1]) else ""
        text, count = re.subn(r"\b%s%s" % (re.escape(old), end), new, text)
        if count == 0:
            sys.exit("error: %s does not name %s" % (name, old))
    return text


def read_config(path):
    settings = {"depth": None, "env": None, "files": [], "unmatched": []}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            if fields[0] in ("depth", "env") and len(fields) == 2:
                settings[fields[0]] = fields[1]
            elif fields[0] in ("files", "unmatched") and len(fields) >= 2:
                settings[fields[0]] += fields[1:]
            else:
                sys.exit("error: %s: cannot read '%s'" % (path, line.strip()))
    if not (settings["depth"] and settings["env"]):
        sys.exit("error: %s needs a depth and an env" % path)
    return settings


def prove_miter(row, work, timeout):
    """A combinational miter in equiv/<id>.sv, with and without its assumptions."""
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    mutant = os.path.join(work, module + "_mutant.sv")
    with open(mutant, "w") as handle:
        handle.write(mutant_text(row, [("module " + module, "module %s_mutant" % module)]))
    sources = [PACKAGE, os.path.join(ROOT, row["file"]), mutant,
               os.path.join(HERE, row["id"] + ".sv")]
    sby_file(os.path.join(work, "proof.sby"), row, sources, False)
    sby_file(os.path.join(work, "free.sby"), row, sources, True)
    return sby(work, "proof", timeout), sby(work, "free", timeout)


def join(work, name, settings, sources, unmatched, timeout):
    folder = os.path.join(work, name)
    os.makedirs(folder)
    design = os.path.join(folder, "joined.il")
    wires = os.path.join(folder, "wires.txt")
    blacklist = os.path.join(folder, "unmatched.txt")
    with open(blacklist, "w") as handle:
        handle.write("".join(signal + "\n" for signal in unmatched))
    script = os.path.join(folder, "join.ys")
    with open(script, "w") as handle:
        handle.write(JOIN.format(sources=" ".join(sources), env=settings["env"], wires=wires,
                                 blacklist=blacklist, equiv_assert=EQUIV_ASSERT, design=design))
    with open(os.path.join(folder, "join.log"), "w") as handle:
        if subprocess.run(["yosys", "-q", script], stdout=handle, stderr=subprocess.STDOUT,
                          timeout=timeout).returncode != 0:
            return "join error"

    # A signal that no longer exists would leave the copies matched and the proof empty
    with open(wires) as handle:
        names = {line.strip().split("/", 1)[1] for line in handle
                 if line.startswith(settings["env"] + "/")}
    for signal in unmatched:
        if signal not in names:
            return "unmatched signal %s not found" % signal
    with open(os.path.join(folder, "joined.sby"), "w") as handle:
        handle.write(JOINED_SBY.format(depth=settings["depth"], design=design))
    return sby(folder, "joined", timeout)


def prove_join(row, work, config, timeout):
    """Both copies joined by name, the row's unmatched signals kept apart, and once more with
    every signal matched."""
    settings = read_config(config)
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    env = settings["env"]
    env_file = os.path.join(HERE, env + ".sv")
    mutant = os.path.join(work, module + "_mutant.sv")
    mutant_env = os.path.join(work, env + "_mutant.sv")
    with open(mutant, "w") as handle:
        handle.write(mutant_text(row, [("module " + module, "module %s_mutant" % module)]))
    with open(env_file) as handle:
        text = handle.read()
    with open(mutant_env, "w") as handle:
        handle.write(rename(text, env_file, [("module " + env, "module %s_mutant" % env),
                                             (module + " ", module + "_mutant ")]))
    sources = ([PACKAGE] + [os.path.join(ROOT, f) for f in settings["files"]]
               + [os.path.join(ROOT, row["file"]), env_file, mutant, mutant_env])
    proof = join(work, "proof", settings, sources, settings["unmatched"], timeout)
    free = join(work, "free", settings, sources, [], timeout)
    return proof, free


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("id")
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()

    rows = [row for row in read_table() if row["id"] == args.id]
    if not rows:
        sys.exit("error: no row %s in the table" % args.id)
    row = rows[0]
    if not any(os.path.isfile(os.path.join(HERE, row["id"] + suffix)) for suffix in (".sv", ".cfg")):
        sys.exit("error: no miter or configuration for %s" % row["id"])

    work = os.path.join(ROOT, "build", "ldpc_mutants", "equiv", row["id"])
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)

    # The proof must pass, and with the miter's assumptions dropped, or with every signal
    # matched, it must fail, which shows that the assertions see the fault
    config = os.path.join(HERE, row["id"] + ".cfg")
    if os.path.isfile(config):
        proof, free = prove_join(row, work, config, args.timeout)
    else:
        proof, free = prove_miter(row, work, args.timeout)
    print("%s: proof %s, check of the assertions %s" % (row["id"], proof, free))
    if proof == "PASS" and free == "FAIL":
        print("%s proved equivalent" % row["id"])
        return
    sys.exit("error: %s not proved (logs in %s)" % (row["id"], os.path.relpath(work, ROOT)))


if __name__ == "__main__":
    main()

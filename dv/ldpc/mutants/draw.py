#!/usr/bin/env python3
"""Draws the decoder's mutant lines and writes their rows into dv/ldpc/mutants/mutants.tsv."""

import argparse
import hashlib
import importlib.util
import os
import re
import subprocess
import sys
import tempfile

HERE = os.path.dirname(os.path.abspath(__file__))

# The detector's parser, operators and classes, loaded by path because both scripts are draw.py
_spec = importlib.util.spec_from_file_location(
    "detector_draw", os.path.join(HERE, "..", "..", "mutants", "draw.py"))
detector = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(detector)

ROOT = os.path.normpath(os.path.join(HERE, "..", "..", ".."))
TABLE = os.path.join(HERE, "mutants.tsv")
COLUMNS = detector.COLUMNS
OPERATORS = detector.OPERATORS

SEED = "llandeilo-sd ldpc mutants"
TOTAL = 30

# Unit files and the test that must catch a fault in each
UNITS = {
    "datapath": [
        ("rtl/ldpc/lsd_ldpc_datapath.sv", "ldpc_datapath_schedule"),
        ("rtl/ldpc/lsd_ldpc_shifter.sv", "ldpc_datapath_shifter"),
        ("rtl/ldpc/lsd_ldpc_cn.sv", "ldpc_datapath_cn"),
        ("rtl/ldpc/lsd_ldpc_update.sv", "ldpc_datapath_schedule"),
        ("rtl/ldpc/lsd_ldpc_msg_mem.sv", "ldpc_datapath_schedule"),
        ("rtl/ldpc/lsd_ldpc_app_mem.sv", "ldpc_datapath_app_mem"),
        ("rtl/ldpc/lsd_ldpc_q_fifo.sv", "ldpc_datapath_schedule"),
        ("rtl/ldpc/lsd_ldpc_ram.sv", "ldpc_datapath_ram"),
    ],
    "units": [
        ("rtl/ldpc/lsd_ldpc_regs.sv", "ldpc_units_regs"),
        ("rtl/ldpc/lsd_ldpc_dispatch.sv", "ldpc_units_dispatch"),
        ("rtl/ldpc/lsd_ldpc_output.sv", "ldpc_units_output"),
    ],
    "core": [
        ("rtl/ldpc/lsd_ldpc_seq.sv", "ldpc_core_random"),
        ("rtl/ldpc/lsd_ldpc_core.sv", "ldpc_core_random"),
    ],
    "input": [
        ("rtl/ldpc/lsd_ldpc_rate_match.sv", "ldpc_input_errors"),
        ("rtl/ldpc/lsd_ldpc_framing.sv", "ldpc_input_errors"),
        ("rtl/ldpc/lsd_ldpc_input_buffer.sv", "ldpc_input_errors"),
        ("rtl/ldpc/lsd_ldpc_input.sv", "ldpc_input_errors"),
    ],
}

# The random suites of the core and input unit have no flush, so a line that a flush condition
# guards, or that reads the flush itself, goes to the suite that has one
FLUSH_TESTS = {"core": "ldpc_core_flush", "input": "ldpc_input_flush"}


def guards(raw, number):
    """The line and the block headers above it, found by indentation."""
    text = raw[number - 1]
    found = [text.strip()]
    indent = len(text) - len(text.lstrip())
    for previous in reversed(raw[:number - 1]):
        stripped = previous.strip()
        if not stripped or stripped.startswith("//"):
            continue
        depth = len(previous) - len(previous.lstrip())
        if depth < indent:
            found.append(stripped)
            indent = depth
            if depth == 0 or stripped.startswith(("always", "module")):
                break
    return found


def test_for(unit, default, raw, number):
    if unit in FLUSH_TESTS and any(re.search(r"flush", line) for line in guards(raw, number)):
        return FLUSH_TESTS[unit]
    return default


# Classes

def steps_itself(tokens, start, end, name):
    """x <= x + W'(1), whatever the register suffix."""
    for index in range(start, end - 6):
        kind, text, _, _ = tokens[index]
        if (kind == "id" and detector.stem(text) == detector.stem(name)
                and tokens[index + 1][1] in ("+", "-") and tokens[index + 2][0] == "id"
                and [t[1] for t in (tokens[index + 3], tokens[index + 4], tokens[index + 6])]
                == ["'", "(", ")"] and tokens[index + 5][0] == "num"):
            return True
    return False


def counter_stems(candidates):
    """Registers that a line steps by a constant."""
    stems = set()
    for _, _, parsed in candidates:
        _, tokens, regions, name = parsed
        if not name:
            continue
        _, start, end = regions[-1]
        if detector.is_counter(tokens, start, end, name) or steps_itself(tokens, start, end, name):
            stems.add(detector.stem(name))
    return stems


def classify(parsed, counters):
    """The detector's classes. A counter stepped by a cast constant, and every load of a counter,
    are control as well."""
    if detector.classify(parsed) == "control":
        return "control"
    _, _, _, name = parsed
    if name and detector.stem(name) in counters:
        return "control"
    return "datapath"


def all_candidates(units):
    pool = []
    for unit in units:
        for path, test in UNITS[unit]:
            with open(os.path.join(ROOT, path)) as handle:
                raw = handle.read().split("\n")
            lines = detector.candidate_lines(path)
            counters = counter_stems(lines)
            for number, text, parsed in lines:
                options = detector.faults(text, parsed)
                if options:
                    pool.append({"unit": unit, "file": path, "line": number, "text": text,
                                 "class": classify(parsed, counters), "faults": options,
                                 "test": test_for(unit, test, raw, number)})
    return pool


# Seeded shuffles through shuf


def shuffle(items, tag):
    """shuf over items with a random source made from the seed and tag."""
    if not items:
        return []
    stream = b""
    counter = 0
    while len(stream) < 1 << 16:
        stream += hashlib.sha256(("%s/%s/%d" % (SEED, tag, counter)).encode()).digest()
        counter += 1
    with tempfile.NamedTemporaryFile(delete=False) as source:
        source.write(stream)
        source_path = source.name
    try:
        result = subprocess.run(
            ["shuf", "--random-source=" + source_path, "-e", "--"]
            + [str(i) for i in range(len(items))],
            check=True, capture_output=True, text=True)
    finally:
        os.unlink(source_path)
    order = [int(line) for line in result.stdout.split()]
    if sorted(order) != list(range(len(items))):
        sys.exit("error: shuf returned an incomplete permutation")
    return [items[i] for i in order]


# Shares


def spread(units, count, limits, tag):
    """count rows over units as evenly as each unit's limit allows, extras to a shuffled subset."""
    share = {unit: 0 for unit in units}
    left = count
    open_units = [unit for unit in units if limits[unit] > 0]
    while left and open_units:
        even = left // len(open_units)
        capped = [unit for unit in open_units if limits[unit] - share[unit] <= even]
        if capped:
            for unit in capped:
                left -= limits[unit] - share[unit]
                share[unit] = limits[unit]
                open_units.remove(unit)
            continue
        for unit in open_units:
            share[unit] += even
            left -= even
        for unit in shuffle(open_units, tag)[:left]:
            share[unit] += 1
        left = 0
    if left:
        sys.exit("error: %d rows cannot be placed on %s" % (left, " ".join(units)))
    return share


def draw(pool, taken, round_number, control, datapath, units):
    """Even totals per unit, datapath rows as evenly as the units hold such lines, and control
    rows for the rest."""
    available = {(unit, klass): len([c for c in pool if c["unit"] == unit and c["class"] == klass
                                     and (c["file"], c["line"]) not in taken])
                 for unit in units for klass in ("control", "datapath")}
    totals = spread(units, control + datapath,
                    {u: available[(u, "control")] + available[(u, "datapath")] for u in units},
                    "round%d/units" % round_number)
    datapath_limit = {u: min(available[(u, "datapath")], totals[u]) for u in units}
    datapath_share = spread(units, datapath, datapath_limit, "round%d/datapath" % round_number)
    control_share = {u: totals[u] - datapath_share[u] for u in units}
    if sum(control_share.values()) != control:
        sys.exit("error: the shares do not add up to %d control rows" % control)

    picked = []
    for unit in units:
        for klass, share in (("control", control_share[unit]), ("datapath", datapath_share[unit])):
            lines = [c for c in pool if c["unit"] == unit and c["class"] == klass
                     and (c["file"], c["line"]) not in taken]
            chosen = shuffle(lines, "round%d/%s/%s/lines" % (round_number, unit, klass))[:share]
            if len(chosen) < share:
                sys.exit("error: unit %s has only %d %s lines left" % (unit, len(chosen), klass))
            for candidate in chosen:
                options = shuffle(candidate["faults"], "round%d/%s/%d/operator" % (
                    round_number, candidate["file"], candidate["line"]))
                operator, new = options[0]
                picked.append(dict(candidate, operator=operator, new=new))
                taken.add((candidate["file"], candidate["line"]))
    return picked


def read_table():
    rows = []
    if not os.path.exists(TABLE):
        return rows
    with open(TABLE) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            fields = line.split("\t")
            if fields == COLUMNS:
                continue
            if len(fields) != len(COLUMNS):
                sys.exit("error: malformed table row: " + line)
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", action="store_true", help="print the candidate lines only")
    parser.add_argument("--add-control", type=int, default=0)
    parser.add_argument("--add-datapath", type=int, default=0)
    parser.add_argument("--units", nargs="+", default=list(UNITS), choices=list(UNITS))
    args = parser.parse_args()

    pool = all_candidates(args.units)
    if args.list:
        for candidate in pool:
            print("%s\t%s:%d\t%s\t%s\t%s\t%s" % (
                candidate["unit"], candidate["file"], candidate["line"], candidate["class"],
                candidate["test"], candidate["text"], ",".join(f[0] for f in candidate["faults"])))
        return

    rows = read_table()
    if rows:
        if not (args.add_control or args.add_datapath):
            sys.exit("error: %s exists, and a later draw only adds rows "
                     "(--add-control, --add-datapath)" % os.path.relpath(TABLE, ROOT))
        with open(TABLE) as handle:
            header = [line.rstrip("\n") for line in handle if line.startswith("#")]
        round_number = 1 + sum(1 for line in header if line.startswith("# draw "))
        control, datapath = args.add_control, args.add_datapath
    else:
        round_number = 1
        control, datapath = TOTAL // 2, TOTAL - TOTAL // 2
        header = [
            "# Deliberate test bugs for mutation testing of the decoder. Every row is applied by",
            "# dv/ldpc/mutants/run.py to its own copy of the tree under build/ldpc_mutants, never",
            "# to the RTL in rtl/ldpc/.",
            "# A row leaves only when it does not build or its line is gone, and later draws add rows.",
            "# At most two rows may carry a waiver, and each gives its reason.",
            "# A row with a proof target is counted by that equivalence proof, which must pass.",
        ]

    taken = {(row["file"], int(row["line"])) for row in rows}
    picked = draw(pool, taken, round_number, control, datapath, args.units)
    header.append("# draw %d: %d control, %d datapath, units %s" % (
        round_number, control, datapath, " ".join(args.units)))

    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    for offset, pick in enumerate(picked):
        rows.append({"id": "m%02d" % (next_id + offset), "unit": pick["unit"],
                     "file": pick["file"], "line": str(pick["line"]), "class": pick["class"],
                     "operator": pick["operator"], "old": pick["text"], "new": pick["new"],
                     "test": pick["test"], "waiver": "", "proof": ""})

    with open(TABLE, "w") as handle:
        for line in header:
            handle.write(line + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[c] for c in COLUMNS) + "\n")
    print("%d rows in %s" % (len(rows), os.path.relpath(TABLE, ROOT)))


if __name__ == "__main__":
    main()

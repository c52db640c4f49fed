#!/usr/bin/env python3
"""Check that every register of the advance tree survives gatesyn as a register of its own."""

import argparse
import re
import sys
from pathlib import Path

# One instance line of gatesyn's flat netlist: cell type, escaped name, optional suffix, open paren
INSTANCE = re.compile(r"^\s+(\S+)\s+\\(u_advance_tree\.[^\s$\[]+)((?:\[\d+\])*)(\$\S*)?\s+\(")
LEAD = re.compile(r"^\s+(\S+)\s+\\u_outbuf\.advance_lead_q(\$\S*)?\s+\(")
UNITS = ("dispatch", "store", "rotate", "backend", "outbuf")


def package_value(text, name):
    match = re.search(rf"localparam\s+int\s+unsigned\s+{name}\s*=\s*(\d+)\s*;", text)
    if not match:
        raise SystemExit(f"check_advance_tree: {name} not found in lsd_pkg")
    return int(match.group(1))


def expected_registers(package, num_cores):
    leaves = {unit: package_value(package, f"{unit.upper()}_LEAVES") for unit in UNITS}
    core_leaves = package_value(package, "CORE_LEAVES")
    names = {f"core_unit_q[{core}]" for core in range(num_cores)}
    names |= {f"core_leaf_q[{index}]" for index in range(num_cores * core_leaves)}
    for unit in UNITS:
        names.add(f"{unit}_unit_q")
        if leaves[unit] == 1:
            names.add(f"{unit}_leaf_q")
        else:
            names |= {f"{unit}_leaf_q[{index}]" for index in range(leaves[unit])}
    return names, core_leaves


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=Path)
    parser.add_argument("--package", type=Path, default=Path("rtl/lsd_pkg.sv"))
    parser.add_argument("--num-cores", type=int, default=8)
    args = parser.parse_args()

    if not args.netlist.is_file():
        print(f"check_advance_tree: {args.netlist} is missing, run the synthesis first")
        return 1
    expected, core_leaves = expected_registers(args.package.read_text(), args.num_cores)

    found = {}
    lead = []
    with args.netlist.open() as netlist:
        for line in netlist:
            match = INSTANCE.match(line)
            if match:
                cell, name, indices, _ = match.groups()
                name = name.removeprefix("u_advance_tree.")
                numbers = [int(n) for n in re.findall(r"\d+", indices)]
                # A two-level name of the core leaves is flattened as the RTL packs it
                if len(numbers) == 2:
                    numbers = [numbers[0] * core_leaves + numbers[1]]
                key = name + "".join(f"[{n}]" for n in numbers)
                found.setdefault(key, []).append(cell)
                continue
            match = LEAD.match(line)
            if match:
                lead.append(match.group(1))

    errors = []
    if len(lead) != 1 or not lead[0].startswith("DFF"):
        errors.append(f"lead register: expected one flip-flop, found {lead}")
    for name in sorted(expected - found.keys()):
        errors.append(f"missing: {name}")
    for name in sorted(found.keys() - expected):
        errors.append(f"not in the RTL: {name}")
    for name in sorted(expected & found.keys()):
        cells = found[name]
        if len(cells) != 1 or not cells[0].startswith("DFF"):
            errors.append(f"{name}: expected one flip-flop, found {cells}")

    level_1 = sum(1 for name in expected if "_unit_q" in name)
    print(f"check_advance_tree: {len(expected)} tree registers expected ({level_1} unit copies, "
          f"{len(expected) - level_1} leaves), {len(expected & found.keys())} found as flip-flops, "
          f"lead register {'found' if len(lead) == 1 else 'missing'}")
    for error in errors:
        print(f"check_advance_tree: {error}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())

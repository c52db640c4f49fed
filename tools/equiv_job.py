#!/usr/bin/env python3
"""Writes the eqcheck job of one routed netlist and lists the layout's physical cells in it."""
import argparse
import collections
import pathlib
import re
import sys

INSTANCE = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\((.*)\)\s*$", re.S)
CONNECTION = re.compile(r"\.\s*(\\\S+|\w+)\s*\(\s*([^()]*?)\s*\)")


def physical_instances(netlist, names):
    """Counts the instances of the given cells, and those of them that connect a net."""
    text = re.sub(r"//[^\n]*|/\*.*?\*/", "", netlist.read_text(), flags=re.S)
    found = collections.Counter()
    connected = []
    for statement in text.split(";"):
        match = INSTANCE.match(statement)
        if not match or match.group(1) not in names:
            continue
        found[match.group(1)] += 1
        nets = [net for _, net in CONNECTION.findall(match.group(3)) if net]
        if nets:
            connected.append(f"{match.group(1)} {match.group(2)}: {', '.join(nets)}")
    return found, connected


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True, help="routed netlist, as the job names it")
    parser.add_argument("--golden", help="a synthesized netlist in place of the RTL reference")
    parser.add_argument("--registers", choices=["paired", "free"], default="paired",
                        help="against a netlist: paired one to one, or free under mode replace")
    parser.add_argument("--top", required=True)
    parser.add_argument("--libs", nargs="+", required=True)
    parser.add_argument("--physical", nargs="*", default=[], help="fill, tap and decap cells")
    parser.add_argument("--threads", type=int, default=4)
    parser.add_argument("--wall", type=int, default=3600)
    parser.add_argument("--folder", required=True, help="where eqcheck runs")
    args = parser.parse_args()

    folder = pathlib.Path(args.folder)
    found, connected = physical_instances(folder / args.netlist, set(args.physical))
    for cell in sorted(found):
        print(f"physical cell {cell}: {found[cell]}")
    if not found:
        print("physical cells: none")

    # A physical cell that connects a net could hide logic, so the job is not written
    if connected:
        for line in connected[:20]:
            print(f"connected physical cell {line}", file=sys.stderr)
        sys.exit(f"{len(connected)} physical cells connect a net")

    # Against the RTL registers are free, since synthesis merges and drops them. Against the
    # synthesized netlist they are paired, since the layout only buffers and resizes. Two
    # syntheses of one unit keep slightly different registers, so between them they are free.
    if args.golden:
        lines = [
            "input_paths:",
            f"  - ['{args.golden}']",
            f"  - ['{args.netlist}']",
            f"verilog_design1_top: '{args.top}'",
            f"verilog_design2_top: '{args.top}'",
            f"liberty_files: {quoted(args.libs)}",
            "registers: paired" if args.registers == "paired" else "mode: replace",
            "clock: ['clk']",
        ]
    else:
        lines = [
            "input_paths:",
            "  - ['in/ref.v', 'in/ref.v.boxes']",
            f"  - ['{args.netlist}', 'in/ref.v.boxes']",
            f"verilog_design1_top: '{args.top}'",
            f"verilog_design2_top: '{args.top}'",
            f"liberty_files: {quoted(args.libs)}",
            "mode: replace",
            "golden_x: dont_care",
            "coarse_cells: true",
            "clock: ['clk']",
            "hints: ['in/stages']",
        ]
    if found:
        lines.append(f"ignored_cells: {quoted(sorted(found))}")
    lines += [
        "report_json: report.json",
        "log_file: eqcheck.log",
        f"threads: {args.threads}",
        f"budget_wall_s: {args.wall}",
    ]
    (folder / "job.yaml").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()

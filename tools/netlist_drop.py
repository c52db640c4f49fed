#!/usr/bin/env python3
"""Copies a netlist without the named modules, so that they can be compared as black boxes."""
import argparse
import pathlib
import re
import sys

MODULE = re.compile(r"^module\s+(\\\S+|[A-Za-z_][\w$]*)", re.M)
END = re.compile(r"^endmodule\b[^\n]*\n?", re.M)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=pathlib.Path)
    parser.add_argument("output", type=pathlib.Path)
    parser.add_argument("--drop", nargs="+", required=True, help="modules to leave out")
    args = parser.parse_args()

    text = args.netlist.read_text()
    kept = []
    dropped = set()
    position = 0
    for match in MODULE.finditer(text):
        if match.start() < position:
            continue
        end = END.search(text, match.end())
        if end is None:
            sys.exit(f"module {match.group(1)} has no endmodule")
        kept.append(text[position:match.start()])
        if match.group(1) in args.drop:
            dropped.add(match.group(1))
        else:
            kept.append(text[match.start():end.end()])
        position = end.end()
    kept.append(text[position:])

    # Every named module must be found, or the box would stand for nothing
    missing = sorted(set(args.drop) - dropped)
    if missing:
        sys.exit(f"modules not in {args.netlist}: {' '.join(missing)}")
    args.output.write_text("".join(kept))
    print(f"{args.netlist.name}: left out {len(dropped)} modules: {' '.join(sorted(dropped))}")


if __name__ == "__main__":
    main()

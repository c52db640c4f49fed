#!/usr/bin/env python3
"""Results table of the layout runs, read from the flow's report folders."""

import argparse
import re
import sys
from pathlib import Path

SLACK = re.compile(
    r"^slack (\w+) (setup|hold) worst (-?[\d.]+) tns (-?[\d.]+) failing (\d+)$"
)
RESET = re.compile(r"^reset (\w+) (setup|hold) worst (-?[\d.]+) outputs (\d+)$")
NETS = re.compile(r"^nets (\d+) routed (\d+)$")
CELLS = re.compile(r"^cells (\d+) area ([\d.]+)$")
WALL = re.compile(r"^wall ([\d.]+) s, peak (\d+) KiB$")
DRC_ENTRY = re.compile(r"^\s*violation type:", re.I)
CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text()


def corner_figures(path):
    figures = {"slack": {}, "reset": {}}
    for line in read(path).splitlines():
        if not line.strip():
            continue
        if match := SLACK.match(line):
            corner, check = match.group(1), match.group(2)
            figures["slack"][corner, check] = (
                float(match.group(3)),
                float(match.group(4)),
                int(match.group(5)),
            )
        elif match := RESET.match(line):
            figures["reset"][match.group(1), match.group(2)] = (
                float(match.group(3)),
                int(match.group(4)),
            )
        elif match := NETS.match(line):
            figures["nets"] = int(match.group(1))
            figures["routed"] = int(match.group(2))
        elif match := CELLS.match(line):
            figures["cells"] = int(match.group(1))
            figures["area"] = float(match.group(2))
        else:
            raise ReportError(f"{path}: unparsed line '{line}'")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in figures["slack"]:
                raise ReportError(f"{path} has no {check} slack at {corner}")
            if (corner, check) not in figures["reset"]:
                raise ReportError(f"{path} has no reset path to an output at {corner}")
    for key in ("nets", "cells"):
        if key not in figures:
            raise ReportError(f"{path} has no {key} line")
    return figures


def drc_count(path):
    # The router writes its report even when it ends clean
    return sum(1 for line in read(path).splitlines() if DRC_ENTRY.match(line))


def wall_time(path):
    text = read(path).strip().splitlines()
    match = WALL.match(text[-1]) if text else None
    if not match:
        raise ReportError(f"{path}: unparsed wall time")
    return float(match.group(1))


def run_row(work, name):
    reports = work / "reports" / "asap7" / name / "base"
    figures = corner_figures(reports / "6_corners.rpt")
    figures["drc"] = drc_count(reports / "5_route_drc.rpt")
    figures["wall"] = wall_time(work / "runs" / name / "runtime.txt")
    figures["name"] = name
    return figures


def passes(row):
    return (
        row["routed"] == row["nets"]
        and row["drc"] == 0
        and all(worst >= 0 for worst, _, _ in row["slack"].values())
    )


def table(rows):
    head = ["run", "cells", "area um2", "nets routed", "DRC"]
    for corner in CORNERS:
        head += [f"{corner} setup (ps)", f"{corner} hold (ps)"]
    head += ["outputs behind rst_n", "wall (min)", "result"]
    body = []
    for row in rows:
        cells = [
            f"``{row['name']}``",
            f"{row['cells']:,}",
            f"{row['area']:,.0f}",
            f"{row['routed']:,} of {row['nets']:,}",
            str(row["drc"]),
        ]
        for corner in CORNERS:
            for check in ("setup", "hold"):
                worst, tns, _ = row["slack"][corner, check]
                cells.append(f"{worst:+.0f} / {tns:.0f}")
        cells.append(str(row["reset"][CORNERS[0], "setup"][1]))
        cells += [f"{row['wall'] / 60:.0f}", "pass" if passes(row) else "fail"]
        body.append(cells)
    widths = [max(len(line[i]) for line in [head] + body) for i in range(len(head))]
    rule = "  ".join("=" * width for width in widths)
    lines = [rule, "  ".join(h.ljust(w) for h, w in zip(head, widths)), rule]
    lines += ["  ".join(c.ljust(w) for c, w in zip(line, widths)) for line in body]
    lines.append(rule)
    return "\n".join(line.rstrip() for line in lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=Path, help="the flow's work folder")
    parser.add_argument("runs", nargs="+", help="run names (design nicknames)")
    args = parser.parse_args()
    try:
        rows = [run_row(args.work, name) for name in args.runs]
    except ReportError as error:
        print(f"results: {error}", file=sys.stderr)
        return 1
    print(table(rows))
    failed = [row["name"] for row in rows if not passes(row)]
    if failed:
        print(f"results: {', '.join(failed)} did not pass", file=sys.stderr)
        return 2
    return 0


if __name__ == "__main__":
    sys.exit(main())

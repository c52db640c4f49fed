#!/usr/bin/env python3
"""Figures and worst paths of synthesis runs, read from their report folders."""

import argparse
import re
import sys
from pathlib import Path

FLOW_040 = re.compile(
    r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
    r"the clock of ([\d.]+) ps is (met with|missed by) ([\d.]+) ps"
)
PATH_HEAD = re.compile(
    r"^Path from (\S+) to (\S+): starts at [-\d.]+, arrives at ([-\d.]+), "
    r"is needed at ([-\d.]+), slack ([-\d.]+)$"
)
ENDPOINT = re.compile(r"^Endpoint (\S+), slack ([-\d.]+)$")
STARTPOINT = re.compile(r"^Startpoint (\S+),")
ASYNC_ARC = re.compile(r"/(RESETN|SETN) -> QN? \(DFF")
WALL = re.compile(r"^wall ([\d.]+) s, peak (\d+) KiB$")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text()


def field(text, name, path):
    match = re.search(rf"^{name} (\S+)$", text, re.M)
    if not match:
        raise ReportError(f"{path} has no '{name}' line")
    return match.group(1)


def kind(start, end):
    source = "reg" if "/" in start else "in"
    sink = "reg" if "/" in end else "out"
    return f"{source}-{sink}"


def estimate_paths(path):
    """Paths of the layout estimate, with their depth in cells."""
    paths = []
    current = None
    for line in read(path).splitlines():
        head = PATH_HEAD.match(line)
        if head:
            start, end = head.group(1), head.group(2)
            current = {
                "start": start,
                "end": end,
                "kind": kind(start, end),
                "slack": float(head.group(5)),
                "depth": 0,
                "rows": 0,
            }
            paths.append(current)
            continue
        if current is None:
            continue
        if not line.strip():
            current = None
            continue
        cells = re.match(r"^\s+[-\d.]+\s+[\d.]+\s+[\d.]+\s+\d+\s+(\S+) \((.*)\)$", line)
        if cells:
            current["rows"] += 1
            if current["rows"] > 1 or current["kind"].startswith("in"):
                current["depth"] += 1
        elif not line.startswith("   arrival"):
            raise ReportError(f"{path}: unparsed line in a path: {line!r}")
    if not paths:
        raise ReportError(f"{path} holds no path")
    return paths


def checked_paths(path):
    """Paths of the timing report under ideal clocks, with their depth in cells."""
    paths = []
    current = None
    for line in read(path).splitlines():
        end = ENDPOINT.match(line)
        if end:
            current = {"end": end.group(1), "slack": float(end.group(2)), "depth": 0}
            paths.append(current)
            continue
        start = STARTPOINT.match(line)
        if start and current is not None:
            current["start"] = start.group(1)
            continue
        if current is not None and " -> " in line:
            if f" {current.get('start')} -> " not in line:
                current["depth"] += 1
    if not paths or any("start" not in p for p in paths):
        raise ReportError(f"{path} holds no complete path")
    for p in paths:
        p["kind"] = kind(p["start"], p["end"])
    return paths


def reset_outputs(path):
    """Paths from rst_n to the outputs, one per output: those through a register's clear or set
    pin, with their slacks, and the outputs that rst_n reaches through logic alone."""
    text = read(path).strip()
    if text.endswith("no path is found") and "Endpoint" not in text:
        raise ReportError(f"{path}: no timed path from rst_n through a clear pin to an output")
    cleared = {}
    logic = []
    end = None
    for line in text.splitlines() + ["Endpoint"]:
        if line.startswith("Endpoint"):
            if end is not None:
                if through_clear:
                    cleared[end] = slack
                else:
                    logic.append(end)
            match = ENDPOINT.match(line)
            end, slack = (match.group(1), float(match.group(2))) if match else (None, None)
            through_clear = False
        elif ASYNC_ARC.search(line):
            through_clear = True
    if not cleared and not logic:
        raise ReportError(f"{path} is neither a path nor 'no path is found'")
    return cleared, logic


def macros(path):
    text = read(path)
    match = re.search(r"^\s+(\d+)\s+[\d.]+\s+fakeram\S*$", text, re.M)
    return int(match.group(1)) if match else 0


def summarize(folder):
    log = read(folder / "synth.log")
    flow = FLOW_040.search(log)
    if not flow:
        raise ReportError(f"{folder / 'synth.log'} has no result note")
    spare = float(flow.group(6))
    estimate_slack = spare if flow.group(5) == "met with" else -spare

    results_path = folder / "results.txt"
    results = read(results_path)
    wall = WALL.match(read(folder / "runtime.txt").strip())
    if not wall:
        raise ReportError(f"{folder / 'runtime.txt'} is not a run time")

    return {
        "run": folder.name,
        "cells": int(field(results, "cells", results_path)),
        "flops": int(field(results, "registers", results_path)),
        "macros": macros(folder / "cells.txt"),
        "area": float(field(results, "area", results_path)),
        "estimate_slack": estimate_slack,
        "ideal_slack": float(field(results, "worst slack", results_path)),
        "ideal_tns": float(field(results, "total negative slack", results_path)),
        "wall": float(wall.group(1)),
        "memory": int(wall.group(2)) // 1024,
        "estimate": estimate_paths(folder / "estimate.txt"),
        "checked": checked_paths(folder / "timing.txt"),
        "internal": checked_paths(folder / "timing_internal.txt"),
        "reset_outputs": reset_outputs(folder / "reset_outputs.txt"),
    }


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folders", nargs="+", type=Path)
    parser.add_argument("--paths", type=int, default=3)
    args = parser.parse_args()

    failed = False
    runs = []
    for folder in args.folders:
        try:
            runs.append(summarize(folder))
        except ReportError as error:
            print(f"{folder.name}: NOT READ: {error}")
            failed = True

    print(f"{'run':14} {'cells':>8} {'flops':>7} {'macros':>6} {'area um2':>10} "
          f"{'slack est':>9} {'slack ideal':>11} {'reg-reg':>8} {'wall s':>7} {'MiB':>6}")
    for run in runs:
        print(f"{run['run']:14} {run['cells']:8d} {run['flops']:7d} {run['macros']:6d} "
              f"{run['area']:10.1f} {run['estimate_slack']:9.0f} {run['ideal_slack']:11.0f} "
              f"{run['internal'][0]['slack']:8.0f} "
              f"{run['wall']:7.0f} {run['memory']:6d}")

    for run in runs:
        print(f"\n{run['run']}: latest paths by the layout estimate")
        for p in run["estimate"]:
            if p["kind"] == "reg-reg":
                print(f"  {p['slack']:8.1f}  depth {p['depth']:3d}  {p['start']} -> {p['end']}")
        for p in run["estimate"]:
            if p["kind"] != "reg-reg":
                print(f"  {p['slack']:8.1f}  depth {p['depth']:3d}  {p['start']} -> {p['end']}  ({p['kind']})")
        print(f"{run['run']}: worst endpoints under ideal clocks")
        for p in run["checked"][: args.paths]:
            print(f"  {p['slack']:8.1f}  depth {p['depth']:3d}  {p['start']} -> {p['end']}")
        print(f"{run['run']}: worst register-to-register endpoints under ideal clocks")
        for p in run["internal"][: args.paths]:
            print(f"  {p['slack']:8.1f}  depth {p['depth']:3d}  {p['start']} -> {p['end']}")
        cleared, logic = run["reset_outputs"]
        if logic:
            print(f"{run['run']}: FAIL: outputs reached from rst_n through logic: "
                  + " ".join(logic))
            failed = True
        if not cleared:
            print(f"{run['run']}: FAIL: no timed path from rst_n through a clear pin to an output")
            failed = True
        else:
            worst = min(cleared, key=cleared.get)
            print(f"{run['run']}: {len(cleared)} outputs timed from rst_n through clear pins, "
                  f"worst {cleared[worst]:.1f} at {worst}")

    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

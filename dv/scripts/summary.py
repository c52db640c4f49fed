#!/usr/bin/env python3
"""Prints the closing test line. A test without a recorded result counts as failed."""
import pathlib
import sys

results = pathlib.Path(sys.argv[1])
expected = sys.argv[2:]
counts = {"PASS": 0, "FAIL": 0, "XFAIL": 0, "XPASS": 0}
for name in expected:
    entry = results / name
    if entry.is_file():
        counts[entry.read_text().strip()] += 1
    else:
        counts["FAIL"] += 1
        print(f"FAIL {name} (no result recorded)")
if not expected:
    counts["FAIL"] += 1
    print("no test is defined")
print(f"known failures: {counts['XFAIL']}, known failures that passed: {counts['XPASS']}")
print(f"{counts['PASS'] + counts['XPASS']} passed, {counts['FAIL']} failed")
sys.exit(1 if counts["FAIL"] else 0)

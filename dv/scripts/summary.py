#!/usr/bin/env python3
"""Prints the closing test line and fails when a test failed or did not record a result."""
import pathlib
import sys

results = pathlib.Path(sys.argv[1])
counts = {"PASS": 0, "FAIL": 0, "XFAIL": 0, "XPASS": 0}
if results.is_dir():
    for entry in sorted(results.iterdir()):
        counts[entry.read_text().strip()] += 1
if not any(counts.values()):
    counts["FAIL"] += 1
    print("no test recorded a result")
print(f"known failures: {counts['XFAIL']}, known failures that passed: {counts['XPASS']}")
print(f"{counts['PASS'] + counts['XPASS']} passed, {counts['FAIL']} failed")
sys.exit(1 if counts["FAIL"] else 0)

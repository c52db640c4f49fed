#!/usr/bin/env python3
"""Line, branch and cover point figures of the RTL from merged Verilator coverage data."""
import argparse
import collections
import pathlib
import re
import sys

TARGET = 90.0
RTL_FILE = re.compile(r"rtl/lsd_\w+\.sv")
NOT_RTL = re.compile(r"rtl/(lsd_\w+_checker|lsd_pkg|lsd_qr_pkg|lsd_top_bind|lsd_cover)\.sv")
COVER_LABEL = re.compile(r"^\s*(\w+_c)\s*:\s*$", re.M)


def read_points(path):
    """Counts per coverage point, summed over instances, parameter sets and models."""
    points = collections.Counter()
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("#") or not line.strip():
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            sys.exit(f"error: {path}:{number}: unparsed line")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        try:
            key = (fields["f"], int(fields["l"]), int(fields.get("n", 0)), fields["t"],
                   fields.get("o", ""))
        except (KeyError, ValueError):
            sys.exit(f"error: {path}:{number}: point without file, line or page")
        points[key] += int(match.group(2))
    return points


def read_exclusions(path):
    """Excluded line ranges by file and kind (line, branch or any), with their reasons."""
    exclusions = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        match = re.fullmatch(r"(rtl/\S+\.sv):(\d+)(?:-(\d+))?\s+(line|branch|any)\s+(\S.*)",
                             text)
        if not match:
            sys.exit(f"error: {path}:{number}: expected 'file:line[-line] line|branch|any reason'")
        first = int(match.group(2))
        last = int(match.group(3) or first)
        exclusions.append((match.group(1), first, last, match.group(4), match.group(5)))
    return exclusions


def excluded(exclusions, source, line, kind):
    """Index of the exclusion that covers the point, or None."""
    for index, (path, first, last, what, _) in enumerate(exclusions):
        if path == source and first <= line <= last and what in (kind, "any"):
            return index
    return None


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", type=pathlib.Path, help="merged coverage data")
    parser.add_argument("--exclusions", type=pathlib.Path, required=True)
    parser.add_argument("--tree", type=pathlib.Path, default=pathlib.Path("."),
                        help="copy of the sources that the data was taken from")
    parser.add_argument("--report", type=pathlib.Path, required=True)
    args = parser.parse_args()

    points = read_points(args.data)
    exclusions = read_exclusions(args.exclusions)
    used = collections.Counter()
    excluded_points = 0

    # Line and branch points of the RTL
    files = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    missed = collections.defaultdict(list)
    for key, count in sorted(points.items()):
        source, line, column, kind, comment = key
        if kind not in ("line", "branch") or not RTL_FILE.fullmatch(source):
            continue
        if NOT_RTL.fullmatch(source):
            continue
        index = excluded(exclusions, source, line, kind)
        if index is not None:
            used[index] += 1
            excluded_points += 1
            continue
        figure = files[source][kind]
        figure[1] += 1
        if count:
            figure[0] += 1
        else:
            missed[source].append(f"{source}:{line}:{column} {kind} {comment}")

    unused = [exclusions[index] for index in range(len(exclusions)) if index not in used]
    if not files:
        sys.exit("error: no RTL line or branch point in the data")

    out = []
    out.append(f"{'file':32} {'lines':>18} {'branches':>18}")
    total = {"line": [0, 0], "branch": [0, 0]}
    for source in sorted(files):
        cells = []
        for kind in ("line", "branch"):
            hit, all_points = files[source][kind]
            total[kind][0] += hit
            total[kind][1] += all_points
            shown = f"{percent(hit, all_points):6.1f}%" if all_points else "    n/a"
            cells.append(f"{shown} {hit:4}/{all_points:<4}")
        out.append(f"{source:32} {cells[0]:>18} {cells[1]:>18}")
    line_figure = percent(*total["line"])
    branch_figure = percent(*total["branch"])
    out.append(f"{'total':32} {line_figure:6.1f}% {total['line'][0]:4}/{total['line'][1]:<4} "
               f"{branch_figure:6.1f}% {total['branch'][0]:4}/{total['branch'][1]:<4}")
    out.append(f"excluded points: {excluded_points} ({len(exclusions)} entries in exclusions.txt)")
    for index, (source, first, last, kind, reason) in enumerate(exclusions):
        count = used[index]
        out.append(f"  {source}:{first}-{last} {kind}, {count} point{'' if count == 1 else 's'}: "
                   f"{reason}")

    # Cover points of the test plan, by label over every instance
    covers = "rtl/lsd_cover.sv"
    declared = COVER_LABEL.findall((args.tree / covers).read_text())
    hits = collections.Counter()
    seen = set()
    for key, count in points.items():
        if key[3] == "user" and key[0] == covers:
            label = key[4].rsplit(".", 1)[-1]
            hits[label] += count
            seen.add(label)
    out.append("")
    out.append(f"{'cover point':28} {'hits':>10}")
    for label in declared:
        state = f"{hits[label]:10}" if label in seen else "   no data"
        out.append(f"{label:28} {state}")
    never = [label for label in declared if label in seen and not hits[label]]
    absent = [label for label in declared if label not in seen]
    out.append(f"never hit: {' '.join(never) if never else 'none'}")

    summary = "\n".join(out)
    details = ["", "Uncovered points"]
    for source in sorted(missed):
        details.extend(missed[source])
    args.report.write_text(summary + "\n" + "\n".join(details) + "\n")
    print(summary)
    print(f"uncovered points are listed in {args.report}")

    failed = False
    for source, first, last, kind, _ in unused:
        print(f"error: exclusion {source}:{first}-{last} {kind} matches no point")
        failed = True
    if absent:
        print(f"error: no data for cover points {' '.join(absent)}")
        failed = True
    if not declared:
        print(f"error: no cover point declared in {covers}")
        failed = True
    for kind, figure in (("line", line_figure), ("branch", branch_figure)):
        if figure < TARGET:
            print(f"FAIL: {kind} coverage {figure:.1f}% is below {TARGET:.0f}%")
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

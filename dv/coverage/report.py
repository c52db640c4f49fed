#!/usr/bin/env python3
"""Line, branch and cover point figures of each block's RTL from merged Verilator coverage data."""
import argparse
import collections
import dataclasses
import pathlib
import re
import sys

TARGET = 90.0
COVER_LABEL = re.compile(r"^\s*(\w+_c)\s*:\s*$", re.M)
EXCLUSION = re.compile(
    r'(rtl/\S+\.sv)\s+"([^"]+)"(?:\s+"([^"]+)")?\s+(line|branch|any|cover)\s+(\S.*)')


@dataclasses.dataclass
class Block:
    title: str
    rtl: re.Pattern
    not_rtl: re.Pattern
    covers: str
    # Generated constant tables, whose many case items could hide a shortfall in the rest
    tables: re.Pattern
    # Every cover point must be hit or listed in the exclusions with its reason
    strict_covers: bool


BLOCKS = {
    "detector": Block(
        "detector",
        re.compile(r"rtl/lsd_\w+\.sv"),
        re.compile(r"rtl/(lsd_\w+_checker|lsd_pkg|lsd_qr_pkg|lsd_top_bind|lsd_cover)\.sv"),
        "rtl/lsd_cover.sv",
        re.compile(r"rtl/lsd_rsqrt_table\.sv"),
        False),
    "ldpc": Block(
        "decoder",
        re.compile(r"rtl/ldpc/lsd_ldpc_\w+\.sv"),
        re.compile(r"rtl/ldpc/lsd_ldpc_(\w+_checker|pkg|top_bind|core_bind|cover)\.sv"),
        "rtl/ldpc/lsd_ldpc_cover.sv",
        re.compile(r"rtl/ldpc/lsd_ldpc_code_rom\.sv"),
        True),
}


@dataclasses.dataclass
class Exclusion:
    source: str
    first: int
    last: int
    kind: str
    reason: str
    text: str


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


def read_exclusions(path, tree):
    """Excluded line ranges by file and kind, each found by the text of its first and last line
    in the copy that the data was taken from, with their reasons. A cover entry names a cover
    point by its label."""
    exclusions = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        match = EXCLUSION.fullmatch(text)
        if not match:
            sys.exit(f'error: {path}:{number}: expected \'file "first text" ["last text"] '
                     f"line|branch|any|cover reason'")
        source, first_text, last_text, kind, reason = match.groups()
        if kind == "cover":
            exclusions.append(Exclusion(source, 0, 0, kind, reason, first_text))
            continue
        try:
            lines = (tree / source).read_text().splitlines()
        except OSError:
            sys.exit(f"error: {path}:{number}: {source} cannot be read")
        starts = [index for index, body in enumerate(lines, 1) if first_text in body]
        if len(starts) != 1:
            sys.exit(f'error: {path}:{number}: "{first_text}" is on {len(starts)} lines of '
                     f"{source}, expected one")
        first = last = starts[0]
        if last_text:
            ends = [index for index, body in enumerate(lines, 1)
                    if index >= first and last_text in body]
            if not ends:
                sys.exit(f'error: {path}:{number}: "{last_text}" is not found in {source} '
                         f"from line {first}")
            last = ends[0]
        exclusions.append(Exclusion(source, first, last, kind, reason, first_text))
    return exclusions


def excluded(exclusions, source, line, kind):
    """Index of the exclusion that covers the point, or None."""
    for index, entry in enumerate(exclusions):
        if (entry.source == source and entry.first <= line <= entry.last
                and entry.kind in (kind, "any")):
            return index
    return None


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def report_block(block, points, exclusions, tree):
    """Printed lines, uncovered points and errors of one block."""
    out = [block.title, "=" * len(block.title)]
    errors = []
    mine = [index for index, entry in enumerate(exclusions)
            if block.rtl.fullmatch(entry.source) and (entry.kind == "cover") ==
            (entry.source == block.covers)]
    used = collections.Counter()
    excluded_points = 0

    # Line and branch points of the RTL
    files = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    missed = []
    for key, count in sorted(points.items()):
        source, line, column, kind, comment = key
        if kind not in ("line", "branch") or not block.rtl.fullmatch(source):
            continue
        if block.not_rtl.fullmatch(source):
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
            missed.append(f"{source}:{line}:{column} {kind} {comment}")

    if not files:
        errors.append(f"error: no {block.title} line or branch point in the data")

    out.append(f"{'file':36} {'lines':>18} {'branches':>18}")
    total = {"line": [0, 0], "branch": [0, 0]}
    rest = {"line": [0, 0], "branch": [0, 0]}
    for source in sorted(files):
        cells = []
        for kind in ("line", "branch"):
            hit, all_points = files[source][kind]
            for sums in (total, rest) if not block.tables.fullmatch(source) else (total,):
                sums[kind][0] += hit
                sums[kind][1] += all_points
            shown = f"{percent(hit, all_points):6.1f}%" if all_points else "    n/a"
            cells.append(f"{shown} {hit:4}/{all_points:<4}")
        out.append(f"{source:36} {cells[0]:>18} {cells[1]:>18}")
    figures = []
    for name, sums in (("total", total), ("total without tables", rest)):
        line_figure = percent(*sums["line"])
        branch_figure = percent(*sums["branch"])
        figures.append((name, line_figure, branch_figure))
        out.append(f"{name:36} {line_figure:6.1f}% {sums['line'][0]:4}/{sums['line'][1]:<4} "
                   f"{branch_figure:6.1f}% {sums['branch'][0]:4}/{sums['branch'][1]:<4}")
    ranges = [index for index in mine if exclusions[index].kind != "cover"]
    out.append(f"excluded points: {excluded_points} ({len(ranges)} entries in exclusions.txt)")
    for index in ranges:
        entry = exclusions[index]
        count = used[index]
        out.append(f"  {entry.source}:{entry.first}-{entry.last} {entry.kind}, {count} "
                   f"point{'' if count == 1 else 's'}: {entry.reason}")
        if not count:
            errors.append(f"error: exclusion {entry.source}:{entry.first}-{entry.last} "
                          f"{entry.kind} matches no point")

    # Cover points of the test plan, by label over every instance
    covers_path = tree / block.covers
    declared = COVER_LABEL.findall(covers_path.read_text()) if covers_path.is_file() else []
    if not declared:
        errors.append(f"error: no cover point declared in {block.covers}")
    hits = collections.Counter()
    seen = set()
    for key, count in points.items():
        if key[3] == "user" and key[0] == block.covers:
            label = key[4].rsplit(".", 1)[-1]
            hits[label] += count
            seen.add(label)
    waived = {exclusions[index].text: index for index in mine if exclusions[index].kind == "cover"}
    out.append("")
    out.append(f"{'cover point':32} {'hits':>10}")
    for label in declared:
        state = f"{hits[label]:10}" if label in seen else "   no data"
        note = "  (listed as never hit)" if label in waived else ""
        out.append(f"{label:32} {state}{note}")
    never = [label for label in declared if label in seen and not hits[label]]
    absent = [label for label in declared if label not in seen]
    out.append(f"never hit: {' '.join(never) if never else 'none'}")
    for label, index in waived.items():
        out.append(f"  {label}: {exclusions[index].reason}")
        if label not in declared:
            errors.append(f"error: exclusion of cover point {label}, which is not declared")
        elif hits[label]:
            errors.append(f"error: cover point {label} is listed as never hit but was hit "
                          f"{hits[label]} times")
    if absent:
        errors.append(f"error: no data for cover points {' '.join(absent)}")
    if block.strict_covers:
        unlisted = [label for label in never if label not in waived]
        if unlisted:
            errors.append(f"FAIL: cover points never hit and not listed with a reason: "
                          f"{' '.join(unlisted)}")

    for name, line_figure, branch_figure in figures:
        for kind, figure in (("line", line_figure), ("branch", branch_figure)):
            if figure < TARGET:
                errors.append(f"FAIL: {block.title} {kind} coverage {figure:.1f}% ({name}) is "
                              f"below {TARGET:.0f}%")
    return out, missed, errors


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", type=pathlib.Path, help="merged coverage data")
    parser.add_argument("blocks", nargs="+", choices=sorted(BLOCKS))
    parser.add_argument("--exclusions", type=pathlib.Path, required=True)
    parser.add_argument("--tree", type=pathlib.Path, default=pathlib.Path("."),
                        help="copy of the sources that the data was taken from")
    parser.add_argument("--report", type=pathlib.Path, required=True)
    args = parser.parse_args()

    points = read_points(args.data)
    exclusions = read_exclusions(args.exclusions, args.tree)
    errors = []
    for entry in exclusions:
        if not any(block.rtl.fullmatch(entry.source) for block in BLOCKS.values()):
            errors.append(f"error: exclusion of {entry.source}, which is no block's RTL")
    summary = []
    details = ["", "Uncovered points"]
    for name in args.blocks:
        out, missed, block_errors = report_block(BLOCKS[name], points, exclusions, args.tree)
        if summary:
            summary.append("")
        summary.extend(out)
        details.extend(missed)
        errors.extend(block_errors)

    text = "\n".join(summary)
    args.report.write_text(text + "\n" + "\n".join(details) + "\n")
    print(text)
    print(f"uncovered points are listed in {args.report}")
    for error in errors:
        print(error)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Draws the mutant lines and writes their rows into dv/mutants/mutants.tsv."""

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "waiver",
           "proof"]

# Unit files and the test that must catch a fault in each
UNITS = {
    "jobs": [
        ("rtl/lsd_regs.sv", "jobs_regs"),
        ("rtl/lsd_chan_if.sv", "jobs_chan"),
        ("rtl/lsd_bank_ctrl.sv", "jobs_chan"),
    ],
    "qr": [
        ("rtl/lsd_qr.sv", "qr_unit"),
        ("rtl/lsd_qr_start.sv", "qr_unit"),
        ("rtl/lsd_qr_step.sv", "qr_unit"),
        ("rtl/lsd_rsqrt.sv", "qr_rsqrt"),
    ],
    "vecpath": [
        ("rtl/lsd_chan_store.sv", "vecpath_store"),
        ("rtl/lsd_rotate.sv", "vecpath_rotate"),
        ("rtl/lsd_dispatch.sv", "vecpath_dispatch"),
        ("rtl/lsd_outbuf.sv", "vecpath_outbuf"),
    ],
    "core": [
        ("rtl/lsd_core.sv", "core_random"),
        ("rtl/lsd_slot_ctrl.sv", "core_random"),
        ("rtl/lsd_metric.sv", "core_random"),
        ("rtl/lsd_child_order.sv", "core_child_order"),
    ],
    "merge": [
        ("rtl/lsd_merge.sv", "merge_unit"),
        ("rtl/lsd_root.sv", "merge_root"),
    ],
    "backend": [
        ("rtl/lsd_traceback.sv", "backend_dense"),
        ("rtl/lsd_llr.sv", "backend_dense"),
        ("rtl/lsd_backend.sv", "backend_dense"),
    ],
}

# Fault operators, in the order they are offered to the draw
OPERATORS = [
    "invert_condition",
    "stuck_true",
    "stuck_false",
    "and_or_swap",
    "eq_ne_swap",
    "relational_edge",
    "add_sub_swap",
    "constant_off_by_one",
    "drop_term",
    "mux_swap",
    "shift_amount",
    "bitwise_and_or_swap",
]

SEED = "llandeilo-sd mutants"
PER_CLASS = 15

KEYWORDS = {
    "logic", "wire", "reg", "bit", "byte", "int", "integer", "shortint", "longint", "genvar",
    "localparam", "parameter", "typedef", "import", "module", "endmodule", "function",
    "endfunction", "task", "endtask", "input", "output", "inout", "begin", "end", "else",
    "always", "always_ff", "always_comb", "always_latch", "initial", "case", "casez", "unique",
    "priority", "endcase", "default", "generate", "endgenerate", "for", "while", "return",
    "assert", "assume", "cover", "property", "struct", "enum", "automatic", "static", "var",
}

CONTROL_NAME = re.compile(
    r"valid|ready|enable|_en$|^en_|busy|pending|active|start|finish|done|flush|advance|push|pop|"
    r"keep|count|ptr|pointer|state|mode|wait|issue|first|last|phase|stall|select|irq|error|"
    r"full|empty|accept|taken|tvalid|tready|tlast|load|write|read|req|ack|grant|level|index|"
    r"cycle|slot|bank|step|match|found|open|skip|lock|freeze|hold|pause|tick|timer|next|"
    r"go$|^go_|clear|run|ctrl")

TOKEN = re.compile(
    r"\s+|"
    r"(?P<num>\d+\s*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_]+|'[01xXzZ]|\d+(?!\d))|"
    r"(?P<id>\$?[A-Za-z_][\w$]*)|"
    r"(?P<op><<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|->|::|\+:|-:|[-+*/%&|^~!<>?:=(){}\[\],;.'#@])")


def tokenize(text):
    tokens = []
    position = 0
    while position < len(text):
        match = TOKEN.match(text, position)
        if not match:
            raise ValueError("cannot tokenize: " + text)
        if match.lastgroup:
            tokens.append((match.lastgroup, match.group(), match.start(), match.end()))
        position = match.end()
    return tokens


def strip_comments(lines):
    clean = []
    in_block = False
    for line in lines:
        out = ""
        index = 0
        while index < len(line):
            if in_block:
                close = line.find("*/", index)
                if close < 0:
                    index = len(line)
                else:
                    in_block = False
                    index = close + 2
            elif line.startswith("//", index):
                break
            elif line.startswith("/*", index):
                in_block = True
                index += 2
            else:
                out += line[index]
                index += 1
        clean.append(out.rstrip())
    return clean


def matching(tokens, open_index):
    pairs = {"(": ")", "[": "]", "{": "}"}
    depth = 0
    want = pairs[tokens[open_index][1]]
    for index in range(open_index, len(tokens)):
        text = tokens[index][1]
        if text == tokens[open_index][1]:
            depth += 1
        elif text == want:
            depth -= 1
            if depth == 0:
                return index
    return None


def balanced(tokens):
    depth = 0
    for _, text, _, _ in tokens:
        if text in "([{" and len(text) == 1:
            depth += 1
        elif text in ")]}" and len(text) == 1:
            depth -= 1
            if depth < 0:
                return False
    return depth == 0


def lvalue_end(tokens, start):
    """Index after an lvalue starting at start, or None."""
    if start >= len(tokens):
        return None
    if tokens[start][1] == "{":
        close = matching(tokens, start)
        return None if close is None else close + 1
    if tokens[start][0] != "id" or tokens[start][1] in KEYWORDS or tokens[start][1][0] == "$":
        return None
    index = start + 1
    while index < len(tokens):
        text = tokens[index][1]
        if text == "[":
            close = matching(tokens, index)
            if close is None:
                return None
            index = close + 1
        elif text == "." and index + 1 < len(tokens) and tokens[index + 1][0] == "id":
            index += 2
        else:
            break
    return index


def lvalue_name(tokens, start, end):
    depth = 0
    names = []
    for kind, text, _, _ in tokens[start:end]:
        if text in ("[", "{"):
            depth += 1
        elif text in ("]", "}"):
            depth -= 1
        elif kind == "id" and depth == 0:
            names.append(text)
    return ".".join(names)


def parse_statement(tokens, start):
    """Regions of an assignment starting at start: (lhs name, rhs token range) or None."""
    if start < len(tokens) and tokens[start][1] == "assign":
        start += 1
    end = lvalue_end(tokens, start)
    if end is None or end >= len(tokens) or tokens[end][1] not in ("=", "<="):
        return None
    if tokens[-1][1] != ";":
        return None
    rhs = (end + 1, len(tokens) - 1)
    if rhs[1] <= rhs[0]:
        return None
    return lvalue_name(tokens, start, end), rhs


def parse_line(text):
    """Returns (kind, regions, lhs name) of a candidate line, or None."""
    try:
        tokens = tokenize(text)
    except ValueError:
        return None
    if not tokens or not balanced(tokens):
        return None
    index = 0
    while index < len(tokens) and tokens[index][1] in ("end", "else"):
        index += 1
    regions = []
    kind = "assign"
    name = ""
    if index < len(tokens) and tokens[index][1] == "if":
        if index + 1 >= len(tokens) or tokens[index + 1][1] != "(":
            return None
        close = matching(tokens, index + 1)
        if close is None:
            return None
        # The reset branch is left alone: a fault there breaks every test at once
        if text[tokens[index + 2][2]:tokens[close - 1][3]].replace(" ", "") == "!rst_n":
            return None
        regions.append(("condition", index + 2, close))
        kind = "if"
        rest = close + 1
        if rest == len(tokens) or (rest == len(tokens) - 1 and tokens[rest][1] == "begin"):
            return kind, tokens, regions, name
        if rest + 1 < len(tokens) and tokens[rest][1] == "begin" and tokens[rest + 1][1] == ":":
            return kind, tokens, regions, name
        statement = parse_statement(tokens[:], rest)
        if statement is None:
            return None
        name, rhs = statement
        regions.append(("rhs",) + rhs)
        return kind, tokens, regions, name
    if index != 0:
        return None

    # Case items keep their label out of the regions
    colon = None
    for position, token in enumerate(tokens):
        if token[1] == ":" and position > 0:
            colon = position
            break
        if token[1] in ("=", "<=", "?", "(", "["):
            break
    start = 0
    if colon is not None:
        start = colon + 1
        kind = "case_item"
    statement = parse_statement(tokens, start)
    if statement is None:
        return None
    name, rhs = statement
    if name.startswith("unused"):
        return None
    regions.append(("rhs",) + rhs)
    return kind, tokens, regions, name


def candidate_lines(path):
    with open(os.path.join(ROOT, path)) as handle:
        raw = handle.read().split("\n")
    clean = strip_comments(raw)
    found = []
    in_header = False
    header_depth = 0
    for number, text in enumerate(clean, start=1):
        stripped = text.strip()
        if not stripped:
            continue

        # Module header and port list
        if re.match(r"^module\b", stripped):
            in_header = True
            header_depth = 0
            seen_paren = False
        if in_header:
            header_depth += stripped.count("(") - stripped.count(")")
            seen_paren = seen_paren or "(" in stripped
            if seen_paren and header_depth == 0 and stripped.endswith(";"):
                in_header = False
            continue
        if stripped.startswith((".", "`", "#")) or "\t" in raw[number - 1]:
            continue
        parsed = parse_line(stripped)
        if parsed is None:
            continue
        if raw[number - 1].strip() != stripped:
            continue
        found.append((number, stripped, parsed))
    return found


def region_is_boolean(tokens, start, end):
    depth = 0
    boolean = False
    for kind, text, _, _ in tokens[start:end]:
        if text in ("(", "[", "{"):
            depth += 1
        elif text in (")", "]", "}"):
            depth -= 1
        elif depth == 0 and text == "?":
            return False
        elif depth == 0 and text in ("&&", "||", "==", "!=", "<", ">", "<=", ">=", "!"):
            boolean = True
    return boolean


def stem(name):
    return re.sub(r"_(q|d|next|s\d+)$", "", name.split(".")[-1])


def is_counter(tokens, start, end, name):
    """x <= x + 1 and its kind, whatever the register suffix."""
    for index in range(start, end - 2):
        kind, text, _, _ = tokens[index]
        if (kind == "id" and stem(text) == stem(name) and tokens[index + 1][1] in ("+", "-")
                and tokens[index + 2][0] == "num"):
            return True
    return False


def classify(parsed):
    """Conditions, enables, state, counters, handshakes and flags are control."""
    kind, tokens, regions, name = parsed
    if kind == "if":
        return "control"
    if any(CONTROL_NAME.search(part) for part in name.lower().split(".")):
        return "control"
    _, start, end = regions[-1]
    if region_is_boolean(tokens, start, end) or is_counter(tokens, start, end, name):
        return "control"
    if end - start == 1 and re.match(r"^1'[bB][01]$", tokens[start][1]):
        return "control"
    return "datapath"


# Operators


def splice(text, tokens, first, last, replacement):
    """Replaces tokens first..last (inclusive) of text."""
    return text[:tokens[first][2]] + replacement + text[tokens[last][3]:]


def binary_positions(tokens, start, end, wanted, top_only=False):
    depth = 0
    found = []
    for index in range(start, end):
        kind, text, _, _ = tokens[index]
        if text in ("(", "[", "{"):
            depth += 1
        elif text in (")", "]", "}"):
            depth -= 1
        elif text in wanted and (depth == 0 or not top_only):
            if text in ("+", "-", "&", "|", "^"):
                previous = tokens[index - 1] if index > start else None
                if previous is None or not (previous[0] in ("id", "num") or previous[1] in (")", "]", "}")):
                    continue
                if text in ("+", "-") and index + 1 < end and tokens[index + 1][1] == ":":
                    continue
            if depth > 0 and bracketed(tokens, start, index):
                continue
            found.append(index)
    return found


def bracketed(tokens, start, index):
    """True when index lies inside [] (widths and selects stay as they are)."""
    stack = []
    for position in range(start, index):
        text = tokens[position][1]
        if text in ("(", "[", "{"):
            stack.append(text)
        elif text in (")", "]", "}") and stack:
            stack.pop()
    return "[" in stack


def op_invert_condition(text, tokens, regions):
    for name, start, end in regions:
        if name == "condition":
            return splice(text, tokens, start, end - 1, "!(" + text[tokens[start][2]:tokens[end - 1][3]] + ")")
    return None


def op_stuck(value):
    def operator(text, tokens, regions):
        for name, start, end in regions:
            if name == "condition":
                return splice(text, tokens, start, end - 1, value)
        name, start, end = regions[-1]
        if region_is_boolean(tokens, start, end):
            return splice(text, tokens, start, end - 1, value)
        return None
    return operator


def swap_first(pairs, top_only=False):
    def operator(text, tokens, regions):
        for _, start, end in regions:
            found = binary_positions(tokens, start, end, pairs.keys(), top_only)
            if found:
                index = found[0]
                return splice(text, tokens, index, index, pairs[tokens[index][1]])
        return None
    return operator


def relational_positions(tokens, start, end):
    found = []
    for index in range(start, end):
        if tokens[index][1] in ("<", ">", "<=", ">=") and not bracketed(tokens, start, index):
            found.append(index)
    return found


def op_relational_edge(text, tokens, regions):
    edge = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    for _, start, end in regions:
        found = relational_positions(tokens, start, end)
        if found:
            index = found[0]
            return splice(text, tokens, index, index, edge[tokens[index][1]])
    return None


def shifted_literal(literal, delta):
    match = re.match(r"^(\d+)\s*'([sS]?)([bBdDhHoO])([0-9a-fA-F_]+)$", literal)
    if match:
        width = int(match.group(1))
        base = {"b": 2, "d": 10, "h": 16, "o": 8}[match.group(3).lower()]
        value = int(match.group(4).replace("_", ""), base)
        new = value + delta
        if new >= 1 << width or new < 0:
            new = value - delta
        if new < 0 or new >= 1 << width:
            return None
        digits = {2: "{:b}", 10: "{:d}", 16: "{:x}", 8: "{:o}"}[base].format(new)
        return "%d'%s%s%s" % (width, match.group(2), match.group(3), digits)
    if re.match(r"^\d+$", literal):
        value = int(literal)
        new = value + delta if value + delta >= 0 else value - delta
        return str(new)
    return None


def op_constant_off_by_one(text, tokens, regions):
    for _, start, end in regions:
        for index in range(start, end):
            kind, literal, _, _ = tokens[index]
            if kind != "num" or bracketed(tokens, start, index):
                continue
            if index + 1 < len(tokens) and tokens[index + 1][1] == "'":
                continue
            new = shifted_literal(literal, 1)
            if new is not None:
                return splice(text, tokens, index, index, new)
    return None


def op_drop_term(text, tokens, regions):
    for _, start, end in regions:
        depth = 0
        if any(tokens[i][1] == "?" for i in range(start, end)):
            continue
        found = binary_positions(tokens, start, end, ("&&", "||", "+", "-", "|", "&", "^"), True)
        if found:
            index = found[-1]
            return text[:tokens[index - 1][3]] + text[tokens[end - 1][3]:]
    return None


def op_mux_swap(text, tokens, regions):
    for _, start, end in regions:
        depth = 0
        question = None
        colon = None
        for index in range(start, end):
            token = tokens[index][1]
            if token in ("(", "[", "{"):
                depth += 1
            elif token in (")", "]", "}"):
                depth -= 1
            elif depth == 0 and token == "?" and question is None:
                question = index
            elif depth == 0 and token == ":" and question is not None:
                colon = index
                break
        if question is None or colon is None:
            continue
        first = text[tokens[question + 1][2]:tokens[colon - 1][3]]
        second = text[tokens[colon + 1][2]:tokens[end - 1][3]]
        if "?" in second or first == second:
            continue
        return text[:tokens[question + 1][2]] + second + " : " + first + text[tokens[end - 1][3]:]
    return None


def op_shift_amount(text, tokens, regions):
    for _, start, end in regions:
        for index in range(start, end - 1):
            if tokens[index][1] in ("<<", ">>", "<<<", ">>>") and tokens[index + 1][0] == "num":
                new = shifted_literal(tokens[index + 1][1], 1)
                if new is not None:
                    return splice(text, tokens, index + 1, index + 1, new)
    return None


APPLY = {
    "invert_condition": op_invert_condition,
    "stuck_true": op_stuck("1'b1"),
    "stuck_false": op_stuck("1'b0"),
    "and_or_swap": swap_first({"&&": "||", "||": "&&"}),
    "eq_ne_swap": swap_first({"==": "!=", "!=": "=="}),
    "relational_edge": op_relational_edge,
    "add_sub_swap": swap_first({"+": "-", "-": "+"}),
    "constant_off_by_one": op_constant_off_by_one,
    "drop_term": op_drop_term,
    "mux_swap": op_mux_swap,
    "shift_amount": op_shift_amount,
    "bitwise_and_or_swap": swap_first({"&": "|", "|": "&"}),
}


def faults(text, parsed):
    _, tokens, regions, _ = parsed
    result = []
    for operator in OPERATORS:
        new = APPLY[operator](text, tokens, regions)
        if new is not None and new != text:
            result.append((operator, new))
    return result


# Seeded shuffles through shuf


def shuffle(items, tag):
    """shuf over items with a random source derived from the seed and tag."""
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
            ["shuf", "--random-source=" + source_path, "-e", "--"] + [str(i) for i in range(len(items))],
            check=True, capture_output=True, text=True)
    finally:
        os.unlink(source_path)
    order = [int(line) for line in result.stdout.split()]
    if sorted(order) != list(range(len(items))):
        sys.exit("error: shuf returned an incomplete permutation")
    return [items[i] for i in order]


def all_candidates():
    pool = []
    for unit, files in UNITS.items():
        for path, test in files:
            for number, text, parsed in candidate_lines(path):
                options = faults(text, parsed)
                if options:
                    pool.append({"unit": unit, "file": path, "line": number, "text": text,
                                 "class": classify(parsed), "faults": options, "test": test})
    return pool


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


def quotas(units, count, tag):
    """count draws spread over units, the remainder to a shuffled subset."""
    share = {unit: count // len(units) for unit in units}
    for unit in shuffle(units, tag)[:count % len(units)]:
        share[unit] += 1
    return share


def draw(pool, taken, round_number, control, datapath, units):
    picked = []
    control_share = quotas(units, control, "round%d/control/units" % round_number)

    # Datapath extras go first to the units without a control extra
    datapath_share = {unit: datapath // len(units) for unit in units}
    extra = datapath % len(units)
    favoured = [u for u in shuffle(units, "round%d/datapath/units" % round_number)
                if control_share[u] == control // len(units)]
    rest = [u for u in shuffle(units, "round%d/datapath/rest" % round_number) if u not in favoured]
    for unit in (favoured + rest)[:extra]:
        datapath_share[unit] += 1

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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", action="store_true", help="print the candidate lines only")
    parser.add_argument("--add-control", type=int, default=0)
    parser.add_argument("--add-datapath", type=int, default=0)
    parser.add_argument("--units", nargs="+", default=list(UNITS), choices=list(UNITS))
    args = parser.parse_args()

    pool = all_candidates()
    if args.list:
        for candidate in pool:
            print("%s\t%s:%d\t%s\t%s\t%s" % (candidate["unit"], candidate["file"], candidate["line"],
                                             candidate["class"], candidate["text"],
                                             ",".join(f[0] for f in candidate["faults"])))
        return

    rows = read_table()
    header = []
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
        control, datapath = PER_CLASS, PER_CLASS
        header = [
            "# Deliberate test faults for mutation testing. Every row is applied by "
            "dv/mutants/run.py",
            "# to its own copy of the tree under build/mutants, never to the RTL in rtl/.",
            "# A row leaves only when it does not build or its line is gone, and later draws "
            "add rows.",
            "# At most two rows may carry a waiver, and each gives its reason.",
            "# A row with a proof target is counted by that equivalence proof, which must pass, "
            "not by a test.",
        ]

    taken = {(row["file"], int(row["line"])) for row in rows}
    picked = draw(pool, taken, round_number, control, datapath, args.units)
    header.append("# draw %d: %d control, %d datapath, units %s" % (
        round_number, control, datapath, " ".join(args.units)))

    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    for offset, pick in enumerate(picked):
        rows.append({"id": "m%02d" % (next_id + offset), "unit": pick["unit"], "file": pick["file"],
                     "line": str(pick["line"]), "class": pick["class"], "operator": pick["operator"],
                     "old": pick["text"], "new": pick["new"], "test": pick["test"], "waiver": "",
                     "proof": ""})

    with open(TABLE, "w") as handle:
        for line in header:
            handle.write(line + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[c] for c in COLUMNS) + "\n")
    print("%d rows in %s" % (len(rows), os.path.relpath(TABLE, ROOT)))


if __name__ == "__main__":
    main()

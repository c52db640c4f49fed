#!/usr/bin/env python3
"""Builds one case of the decoder's top-level testbench from a JSON description."""
import argparse
import fcntl
import hashlib
import json
import math
import os
import pathlib
import re
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv/ldpc/model"))
sys.path.insert(0, str(ROOT / "dv/ldpc/scripts"))

import lsd_ldpc_encoder as encoder  # noqa: E402
import lsd_ldpc_stream as stream  # noqa: E402
from lsd_ldpc_codes import CODES  # noqa: E402

TIMING_TABLE = ROOT / "doc/ldpc/timing_table.rst"
TIMING_SOURCES = ("dv/ldpc/model/lsd_ldpc_timing.py", "dv/ldpc/model/lsd_ldpc_codes.py",
                  "dv/ldpc/scripts/timing_table.py", "rtl/ldpc/lsd_ldpc_pkg.sv")
LIMITS = range(1, 16)
MAX_CORES = 4

# Latency bound terms of the microarchitecture document
C_IN = 8
QUEUE_TO_START = 29
COPY_AND_START = 3 * QUEUE_TO_START
B_MAX = 13
C_OUT = 4

END_KINDS = {"none": 0, "flush": 1, "reset": 2, "flush_at": 3}
# How a segment that starts at reset offers its first beat and APB write (true is cycle1)
AT_RESET = {"cycle1": 1, "cycle0": 2, "in_reset": 3, "held": 4}
TRIGGERS = {"output_beats": 0, "input_beats": 1, "cycles": 2}


def fail(message):
    sys.exit(f"gen_top_case: {message}")


# T_max(code, limit, early termination)

def parse_timing_table(text):
    """T_max rows of the generated cycle table, keyed by (code, early termination)."""
    names = {}
    for index, code in enumerate(CODES):
        length, numerator, denominator = code["name"].split("_")
        names[f"{int(length):,}", f"{numerator}/{denominator}"] = index
    section = text.split("Largest start to done time", 1)
    if len(section) != 2:
        fail("the cycle table has no section of largest start to done times")
    table = {}
    for line in section[1].splitlines():
        cells = re.split(r"\s{2,}", line.strip())
        if len(cells) != 4 + len(LIMITS) or (cells[0], cells[1]) not in names:
            continue
        if cells[2] not in ("on", "off"):
            fail(f"cannot read the cycle table line: {line}")
        table[names[cells[0], cells[1]], cells[2] == "on"] = [int(cell) for cell in cells[4:]]
    if len(table) != 2 * len(CODES):
        fail(f"the cycle table gives {len(table)} of {2 * len(CODES)} rows of T_max")
    return table


def timing_sources_key():
    """Digest of the files that decide T_max, so a stale cache is never used."""
    digest = hashlib.sha256()
    for name in TIMING_SOURCES:
        digest.update((ROOT / name).read_bytes())
    return digest.hexdigest()


def compute_t_max(cache):
    """T_max from the core's timing model, kept in a cache that the tests share."""
    cache = pathlib.Path(cache)
    cache.parent.mkdir(parents=True, exist_ok=True)
    key = timing_sources_key()
    with open(cache.with_suffix(".lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        stored = json.loads(cache.read_text()) if cache.exists() else {}
        if stored.get("sources") != key:
            import timing_table
            table, _ = timing_table.t_max(min(8, os.cpu_count() or 1))
            stored = {"sources": key,
                      "t_max": {f"{code} {int(early)}": row for (code, early), row in table.items()}}
            cache.with_suffix(".tmp").write_text(json.dumps(stored) + "\n")
            cache.with_suffix(".tmp").rename(cache)
    return {(int(key.split()[0]), key.split()[1] == "1"): row for key, row in stored["t_max"].items()}


def load_t_max(cache):
    if TIMING_TABLE.exists():
        return parse_timing_table(TIMING_TABLE.read_text())
    if cache is None:
        fail("doc/ldpc/timing_table.rst is missing and no --t-max-cache is given")
    return compute_t_max(cache)


def latency_bounds(items, t_max):
    """L_bound of every codeword for 1 to MAX_CORES cores, 0 for markers.

    C_in + 87 + T_prev + T_own + (S + 10) * (B_max + C_out), over the items in the order they
    were taken from the input: T_prev is the largest T_max of the S + 8 items before the codeword,
    T_own the larger of its own and that of the codeword before it.
    """
    own = [0 if item.marker else t_max[item.code, item.early_stop][item.limit - 1] for item in items]
    bounds = []
    before = 0
    for number, item in enumerate(items):
        if item.marker:
            bounds.append([0] * MAX_CORES)
            continue
        own_time = max(own[number], before)
        before = own[number]
        row = []
        for cores in range(1, MAX_CORES + 1):
            slots = 2 * cores
            previous = max(own[max(0, number - slots - 8):number], default=0)
            row.append(C_IN + COPY_AND_START + previous + own_time
                       + (slots + 10) * (B_MAX + C_OUT))
        bounds.append(row)
    return bounds


# Stimulus

def entry_of(description):
    """Job table entry, with optional totals split over the codewords as software would."""
    fields = dict(description)
    for name in ("shorten", "puncture", "repeat"):
        if name in fields:
            total = fields.pop(name)
            codewords = max(fields.get("codewords", 1), 1)
            fields[name + "_base"], fields[name + "_extra"] = encoder.split_count(total, codewords)
    return stream.make_entry(**fields)


def job_beats(job, rng, seed):
    """Beats of one job of the case, with its framing edits. A job that is only a run of beats
    outside a job has no entry."""
    index = job.get("job", 0)
    if "stray" in job:
        beats = stream.stray_beats(job["stray"], job=index, seed=seed)
        beats[-1].last = job.get("tlast", False)
        return None, beats
    entry = entry_of(job["entry"])
    if stream.refused(entry):
        count = job.get("beats", 3)
        beats = stream.stray_beats(count, job=index, seed=seed)
        beats[0].first = True
        beats[-1].last = job.get("tlast", True)
    else:
        kind = job.get("llrs", "awgn")
        if kind == "awgn":
            built = stream.make_job(index, entry, seed=seed, ebn0_db=job.get("ebn0_db", 3.0))
        elif kind == "noise":
            amplitude = job.get("amplitude", 16)
            llrs = [np.clip(rng.integers(-amplitude, amplitude + 1,
                                         stream.codeword_counts(entry, q).llrs), -128, 127)
                    for q in range(entry["codewords"])]
            built = stream.make_job(index, entry, seed=seed, llrs=llrs)
        elif kind == "zero":
            llrs = [np.zeros(stream.codeword_counts(entry, q).llrs, dtype=np.int32)
                    for q in range(entry["codewords"])]
            built = stream.make_job(index, entry, seed=seed, llrs=llrs)
        else:
            fail(f"unknown llrs {kind}")
        beats = built.beats
        if "truncate" in job:
            beats = beats[:job["truncate"]]
        beats[-1].last = job.get("tlast", True)

    if "ignored_lanes" in job:
        fill_ignored_lanes(beats, entry, rng)
    before = stream.stray_beats(job.get("stray_before", 0), job=index, seed=seed + 1)
    after = stream.stray_beats(job.get("stray_after", 0), job=index, seed=seed + 2)
    # A tlast in the middle of each stray run ends it, and the beats after it start a new run
    for run in (before, after):
        if run and job.get("stray_tlast"):
            run[len(run) // 2].last = True
    return entry, before + beats + after


def fill_ignored_lanes(beats, entry, rng):
    """Random values in the lanes after each codeword's last LLR, which the decoder ignores."""
    position = 0
    for q in range(entry["codewords"]):
        counts = stream.codeword_counts(entry, q)
        used = counts.llrs - (counts.beats - 1) * stream.IN_LANES
        if position + counts.beats > len(beats):
            return
        lanes = np.array(beats[position + counts.beats - 1].lanes)
        lanes[used:] = rng.integers(-128, 128, stream.IN_LANES - used)
        beats[position + counts.beats - 1].lanes = lanes
        position += counts.beats


def check_expectations(job, items, number):
    expect = job.get("expect")
    if not expect:
        return
    mine = [item for item in items if item.job == job.get("job", 0) and not item.marker]
    if "criterion" in expect:
        wrong = [item.index for item in mine if item.result.criterion != expect["criterion"]]
        if wrong:
            fail(f"job {number}: codewords {wrong} do not have criterion {expect['criterion']}")
    if "iterations_below_limit" in expect:
        short = sum(item.result.iterations < item.limit for item in mine)
        if (short > 0) != expect["iterations_below_limit"]:
            fail(f"job {number}: {short} codewords stop before the limit")


# Case

def template_jobs(description, templates):
    """Jobs named by letters of the case's templates: a mix drawn at random on its own seed, then
    an order as written."""
    letters = ""
    if "mix" in description:
        mix = description["mix"]
        rng = np.random.default_rng(mix.get("seed", 1))
        letters = "".join(rng.choice(list(mix["from"]), mix["count"]))
    letters += description.get("order", "")
    unknown = set(letters) - set(templates)
    if unknown:
        fail(f"no job template for {sorted(unknown)}")
    return [dict(templates[letter]) for letter in letters]


def expand_segments(segments):
    """One segment for each delay of a flush_at end that lists several."""
    expanded = []
    for segment in segments:
        end = segment.get("end", {})
        if end.get("kind") == "flush_at" and "delays" in end:
            for delay in end["delays"]:
                fields = {name: value for name, value in end.items() if name != "delays"}
                expanded.append(dict(segment, end=dict(fields, delay=delay)))
        else:
            expanded.append(segment)
    return expanded


def counts_by_flush(decoder, last_beat, delay):
    """Framing and configuration counts made by the access phase of a FLUSH that falls delay
    cycles after the handshake of last_beat, when every beat is taken in consecutive cycles, so
    that beat numbers count cycles. A counter makes one count a cycle in the order of the beats,
    a count whose cycle is taken moves to the next, and a count after the access phase is
    dropped (interface document, Errors and Flush)."""
    made = {"framing": 0, "config": 0}
    busy = {"framing": -1, "config": -1}
    for error in decoder.error_counts:
        cycle = max(error.beat + error.cycles, busy[error.counter] + 1)
        busy[error.counter] = cycle
        if cycle <= last_beat + delay:
            made[error.counter] += 1
    return made


def build_segment(folder, description, seed, t_max, templates):
    rng = np.random.default_rng(seed)
    entries = {}
    beats = []
    jobs = template_jobs(description, templates) + description.get("jobs", [])
    for number, job in enumerate(jobs):
        entry, job_beat_list = job_beats(job, rng, job.get("llr_seed", seed * 1000 + number))
        index = job.get("job", 0)
        if entry is not None:
            if index in entries and entries[index] != entry:
                fail(f"job {number} gives entry {index} a second set of fields")
            entries[index] = entry
        beats += job_beat_list
    for index, fields in description.get("extra_entries", {}).items():
        entries[int(index)] = entry_of(fields)

    # Entries left at their reset values are not written
    program = description.get("program", True)
    decoder = stream.Decoder(entries if program else {})
    items = decoder.run(beats)
    for number, job in enumerate(jobs):
        check_expectations(job, items, number)
    stream.write_case(folder, entries if program else {}, beats, items, decoder.counters,
                      decoder.irq_status)

    # Beats of jobs whose beats are taken one at a time, and whether the job is still open
    with open(folder / "short_beats.txt", "w") as out:
        for number, framing in enumerate(decoder.beat_framing):
            if framing.short_job:
                out.write(f"{number} {int(framing.open_after)}\n")

    bounds = latency_bounds(items, t_max)
    output_beats = 0
    with open(folder / "items.txt", "w") as out:
        for number, item in enumerate(items):
            count = len(item.beats())
            out.write(f"{int(item.marker)} {item.job} {output_beats} {count} {item.last_input_beat} "
                      + " ".join(str(bound) for bound in bounds[number]) + "\n")
            output_beats += count

    end = description.get("end", {"kind": "none"})
    kind = end.get("kind", "none")
    if kind not in END_KINDS:
        fail(f"unknown end {kind}")
    if kind == "flush" and (decoder.counters["framing"] or decoder.counters["config"]):
        fail("a segment that ends in a flush must hold no framing or configuration error")
    trigger = end.get("trigger", "output_beats")
    if trigger not in TRIGGERS:
        fail(f"unknown trigger {trigger}")
    value = end.get("value", 0)
    if "at_item" in end:
        # An output beat inside an item, counted from the segment's first output beat
        first = sum(len(item.beats()) for item in items[:end["at_item"]])
        value = first + end.get("at_beat", 0)
    counters = decoder.counters
    irq_status = decoder.irq_status
    if kind == "flush_at":
        if description.get("at_reset"):
            fail("a segment that ends in flush_at cannot start at reset")
        # Counts by the rule of the flush, and only their interrupt bits, since the items that
        # leave before the flush depend on timing
        if "delay" not in end or not beats:
            fail("a flush_at end needs a delay and at least one beat")
        value = end["delay"]
        made = counts_by_flush(decoder, len(beats) - 1, value)
        counters = dict(counters, framing=made["framing"], config=made["config"])
        irq_status = ((stream.IRQ_FRAMING if made["framing"] else 0)
                      | (stream.IRQ_CONFIG if made["config"] else 0))
    at_reset = description.get("at_reset", False)
    if at_reset is True:
        at_reset = "cycle1"
    if at_reset and at_reset not in AT_RESET:
        fail(f"unknown at_reset {at_reset}")
    release = stream.after_reset(at_reset) if at_reset else {"beat_taken": -1, "access_done": -1,
                                                             "access_error": False}
    if at_reset == "in_reset" and end.get("hold", 4) < 2:
        fail("an access phase in reset needs a hold of two cycles or more")
    with open(folder / "segment.txt", "w") as out:
        fields = [int(program), AT_RESET.get(at_reset, 0), END_KINDS[kind],
                  TRIGGERS[trigger], value, end.get("wait", 0),
                  int(end.get("expect_full", False)), end.get("hold", 4), len(beats),
                  output_beats, len(items), counters["codewords"],
                  counters["criterion_fail"], counters["framing"], counters["config"],
                  irq_status, release["beat_taken"], release["access_done"],
                  int(release["access_error"])]
        out.write(" ".join(str(field) for field in fields) + "\n")
    return items


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case")
    parser.add_argument("--out", required=True)
    parser.add_argument("--t-max-cache")
    args = parser.parse_args()

    description = json.loads(pathlib.Path(args.case).read_text())
    seed = description.get("seed", 1)
    segments = expand_segments(description.get("segments") or [description])
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    t_max = load_t_max(args.t_max_cache)

    first_items = None
    if segments[0].get("at_reset") == "held":
        fail("the power-on reset has no traffic to hold across it")
    for number, segment in enumerate(segments):
        items = build_segment(out / f"segment{number}", segment, seed + 97 * number, t_max,
                              description.get("templates", {}))
        first_items = first_items or items

    # Settings of the whole case, one "name value" a line. With a paced input, the beats are
    # checked from the first that is offered after the first codeword has been copied.
    settings = {"segments": len(segments)}
    settings.update(description.get("settings", {}))
    if settings.pop("accept_after_copy", False):
        pace = settings["pace"]
        copied = first_items[0].last_input_beat + 1 + math.ceil((C_IN + QUEUE_TO_START) / pace)
        settings["accept_from_beat"] = copied
    with open(out / "case.txt", "w") as text:
        for name, value in settings.items():
            text.write(f"{name} {int(value)}\n")


if __name__ == "__main__":
    main()

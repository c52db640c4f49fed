#!/usr/bin/env python3
"""Checks every vector acceptance of a top-level run against the model's acceptance cycle."""

import argparse
import json
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import lsd_model as model  # noqa: E402

SHOWN = 20


def read_trace(path):
    """Epochs of the testbench's handshake record, with their channel and vector cycles."""
    epochs = []
    complete = False
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        kind = fields[0] if fields else ""
        if kind == "epoch" and len(fields) == 8 and fields[2::2] == ["stall", "stop", "parity"]:
            fields = fields[:2] + fields[3::2]
        try:
            values = [int(value) for value in fields[1:]]
        except ValueError:
            values = None
        if complete or not fields or values is None:
            sys.exit(f"FAIL {path}:{number}: cannot be parsed: {line!r}")
        if kind == "epoch" and len(values) == 4:
            epoch, stall, stop, parity = values
            if epoch != len(epochs):
                sys.exit(f"FAIL {path}:{number}: epoch {epoch} out of order")
            epochs.append({"stall": stall, "stop": stop, "parity": parity, "chan": [],
                           "chan_present": [],
                           "present": [], "accept": [], "pending": None})
        elif kind == "chan" and len(values) == 3 and epochs:
            if values[0] != len(epochs[-1]["chan"]):
                sys.exit(f"FAIL {path}:{number}: channel beat out of order")
            epochs[-1]["chan_present"].append(values[1])
            epochs[-1]["chan"].append(values[2])
        elif kind == "vec" and len(values) == 3 and epochs:
            if values[0] != len(epochs[-1]["accept"]):
                sys.exit(f"FAIL {path}:{number}: vector out of order")
            epochs[-1]["present"].append(values[1])
            epochs[-1]["accept"].append(values[2])
        elif kind == "pending" and len(values) == 2 and epochs:
            if values[0] != len(epochs[-1]["accept"]):
                sys.exit(f"FAIL {path}:{number}: pending vector out of order")
            epochs[-1]["pending"] = values[1]
        elif kind == "end" and not values:
            complete = True
        else:
            sys.exit(f"FAIL {path}:{number}: cannot be parsed: {line!r}")
    if not complete:
        sys.exit(f"FAIL {path}: the trace has no end line, the run did not finish")
    return epochs


def read_rows(path):
    """tuser and tlast of every channel beat."""
    rows = []
    for line in path.read_text().splitlines():
        if line.strip():
            _, user, last = line.split()
            rows.append((int(user, 16), last == "1"))
    return rows


def compare(done, trace, limit):
    """Failures of one epoch and the number of acceptances checked.

    An acceptance is checked when the model or the design puts it before the limit, the first
    cycle in which advance may have been low or the flush or reset came.
    """
    failures = []
    checked = 0
    for number, item in enumerate(done):
        want = item["accept"]
        got = trace["accept"][number] if number < len(trace["accept"]) else None
        if got is None and number == len(trace["accept"]) and trace["pending"] is not None:
            if want < limit:
                failures.append(f"vector {number}: model accepts it in cycle {want}, the design "
                                f"still held it in cycle {limit}")
            break
        if got is None:
            break
        if want >= limit and got >= limit:
            break
        if got != want:
            failures.append(f"vector {number}: acceptance expected in cycle {want} got {got} "
                            f"(presented in cycle {item['present']}, bank ready in cycle "
                            f"{item['bank_ready']}, due {item['due']})")
        checked += 1
    return failures, checked


def check_epoch(meta, rows, epoch_number, trace):
    num_cores = meta["num_cores"]
    jobs = [number for number, job in enumerate(meta["jobs"]) if job["epoch"] == epoch_number]
    first_job = jobs[0]
    first_chan = sum(epoch["channel_beats"] for epoch in meta["epochs"][:epoch_number])
    first_vector = sum(epoch["vector_beats"] for epoch in meta["epochs"][:epoch_number])
    count = meta["epochs"][epoch_number]["vector_beats"]

    # bank READY of every job whose channels were taken before the stop
    stop = trace["stop"] if trace["stop"] >= 0 else None
    beats = []
    for index, cycle in enumerate(trace["chan"]):
        if stop is not None and cycle >= stop:
            break
        user, last = rows[first_chan + index]
        beats.append({"cycle": cycle, "subcarrier": user & 0x3FF, "last": last})
    ready = model.bank_ready_cycles(beats, [meta["jobs"][job]["cfg"] for job in jobs])

    # vectors as the testbench presented them
    items = []
    for local in range(count):
        vector = meta["vectors"][first_vector + local]
        if local < len(trace["present"]):
            present = trace["present"][local]
        elif local == len(trace["present"]) and trace["pending"] is not None:
            present = trace["pending"]
        else:
            break
        job = vector["job"] - first_job
        bank_ready = ready[job] if job < len(ready) else None
        if bank_ready is None:
            break
        items.append({"cfg": meta["jobs"][vector["job"]]["cfg"], "present": present,
                      "bank_ready": bank_ready})

    limits = [cycle for cycle in (trace["stall"], trace["stop"]) if cycle >= 0]
    limit = min(limits) if limits else float("inf")
    parities = (0, 1) if trace["parity"] < 0 else (trace["parity"],)
    results = []
    for parity in parities:
        done = model.schedule(items, num_cores, parity)
        for item, source in zip(done, items):
            item["bank_ready"] = source["bank_ready"]
        failures, checked = compare(done, trace, limit)
        results.append((len(failures), parity, failures, checked))
    results.sort(key=lambda result: result[0])
    _, parity, failures, checked = results[0]
    held = sorted(set().union(*(item["held"] for item in model.schedule(items, num_cores,
                                                                        parity)[:checked])))

    # Channel handshakes. A bank is freed a few advance cycles after the acceptance of its job's
    # last vector, so only acceptances well before the limit tell when.
    last_vector = {}
    for local in range(count):
        last_vector[meta["vectors"][first_vector + local]["job"] - first_job] = local
    last_accepts = [None] * len(jobs)
    for job, local in last_vector.items():
        if local < len(trace["accept"]):
            cycle = trace["accept"][local]
            if cycle + model.FREE_AFTER_LAST_VECTOR < limit:
                last_accepts[job] = cycle
    chan_beats = [dict(beat, present=present) for beat, present in
                  zip(beats, trace["chan_present"])]
    predicted = model.channel_handshakes(chan_beats, [meta["jobs"][job]["cfg"] for job in jobs],
                                         last_accepts)
    chan_checked = 0
    for index, want in enumerate(predicted):
        got = trace["chan"][index] if index < len(trace["chan"]) else None
        if got is None or (stop is not None and want >= stop and got >= stop):
            break
        if got != want:
            failures.append(f"channel beat {index}: handshake expected in cycle {want} got {got} "
                            f"(presented in cycle {trace['chan_present'][index]})")
        chan_checked += 1
    return failures, checked, count, parity, held, chan_checked, len(trace["chan"])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", type=pathlib.Path)
    parser.add_argument("trace", type=pathlib.Path)
    args = parser.parse_args()
    if not args.trace.is_file():
        sys.exit(f"FAIL {args.trace} is missing, the run recorded no handshakes")
    meta = json.loads((args.case / "meta.json").read_text())
    rows = read_rows(args.case / "chan.txt")
    trace = read_trace(args.trace)
    if len(trace) != len(meta["epochs"]):
        sys.exit(f"FAIL the trace holds {len(trace)} epochs, the case {len(meta['epochs'])}")

    total_failures = 0
    for number, epoch in enumerate(trace):
        failures, checked, count, parity, held, chan_checked, chan_count = check_epoch(
            meta, rows, number, epoch)
        parity_text = "parity unknown, " if epoch["parity"] < 0 else ""
        print(f"check_accept: epoch {number}: {checked} of {count} acceptances checked against "
              f"the model ({parity_text}slot parity {parity}), conditions held alone {held}")
        print(f"check_accept: epoch {number}: {chan_checked} of {chan_count} channel handshakes "
              f"checked against the model")
        for failure in failures[:SHOWN]:
            print(f"FAIL epoch {number} {failure}")
        total_failures += len(failures)
    if total_failures:
        sys.exit(f"check_accept: {total_failures} acceptances differ from the model")
    print("check_accept: PASS")


if __name__ == "__main__":
    main()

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
            values = [int(value) for value in fields[1:2 if kind == "ready" else None]]
        except ValueError:
            values = None
        if complete or not fields or values is None:
            sys.exit(f"FAIL {path}:{number}: cannot be parsed: {line!r}")
        if kind == "epoch" and len(values) == 4:
            epoch, stall, stop, parity = values
            if epoch != len(epochs):
                sys.exit(f"FAIL {path}:{number}: epoch {epoch} out of order")
            epochs.append({"stall": stall, "stop": stop, "parity": parity, "chan": [],
                           "chan_present": [], "present": [], "accept": [], "pending": None,
                           "llr": [], "ready_start": None, "ready": []})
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
        elif kind == "llr" and len(values) == 2 and epochs:
            if values[0] != len(epochs[-1]["llr"]):
                sys.exit(f"FAIL {path}:{number}: LLR beat out of order")
            epochs[-1]["llr"].append(values[1])
        elif kind == "ready" and len(fields) == 3 and epochs and set(fields[2]) <= {"0", "1"}:
            epoch = epochs[-1]
            if epoch["ready_start"] is None:
                epoch["ready_start"] = int(fields[1])
            if int(fields[1]) != epoch["ready_start"] + len(epoch["ready"]):
                sys.exit(f"FAIL {path}:{number}: tready record out of order")
            epoch["ready"].extend(int(bit) for bit in fields[2])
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

    An acceptance is checked when the model or the design puts it before the limit, the flush or
    reset that ends the epoch.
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
                            f"{item['bank_ready']}, advance cycle {item['advance']})")
        checked += 1
    return failures, checked


def compare_beats(pops, trace, limit):
    """Failures of the LLR handshakes before the limit against the model's."""
    got = [cycle for cycle in trace["llr"] if cycle < limit]
    for number, (want, cycle) in enumerate(zip(pops, got)):
        if want != cycle:
            return [f"LLR beat {number}: handshake expected in cycle {want} got {cycle}"]
    if len(pops) != len(got):
        return [f"the model gives {len(pops)} LLR handshakes before cycle {limit}, the design "
                f"{len(got)}"]
    return []


def check_epoch(meta, rows, epoch_number, trace):
    num_cores = meta["num_cores"]
    jobs = [number for number, job in enumerate(meta["jobs"]) if job["epoch"] == epoch_number]
    first_job = jobs[0]
    first_chan = sum(epoch["channel_beats"] for epoch in meta["epochs"][:epoch_number])
    first_vector = sum(epoch["vector_beats"] for epoch in meta["epochs"][:epoch_number])
    count = meta["epochs"][epoch_number]["vector_beats"]
    after_reset = epoch_number == 0 or meta["epochs"][epoch_number - 1]["end"] == "reset"
    if trace["ready_start"] is None:
        sys.exit(f"FAIL epoch {epoch_number}: the trace has no tready record")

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

    # The model runs the output buffer from the epoch's first recorded cycle, where it is empty.
    # With no beat held up since reset every cycle before was an advance cycle, which gives the
    # slot parity. After a stall and a flush it is unknown, so both are tried.
    start = trace["ready_start"]
    tready = [0] * start + trace["ready"]
    limit = stop if stop is not None else float("inf")
    parities = (0, 1) if trace["parity"] < 0 else (start % 2,)
    results = []
    for parity in parities:
        done, pops, largest = model.schedule_with_sink(items, tready, num_cores, parity, start,
                                                       stop, after_reset)
        for item, source in zip(done, items):
            item["bank_ready"] = source["bank_ready"]
        failures, checked = compare(done, trace, limit)
        beat_failures = compare_beats(pops, trace, limit)
        results.append((len(failures) + len(beat_failures), parity, failures + beat_failures,
                        checked, done, pops, largest))
    results.sort(key=lambda result: result[0])
    _, parity, failures, checked, done, pops, largest = results[0]
    held = sorted(set().union(*(item["held"] for item in done[:checked])))
    if stop is None and checked < count:
        failures.append(f"only {checked} of {count} acceptances could be checked")

    # Channel handshakes, with each bank's FREE cycle from the model
    last_vector = {}
    for local in range(count):
        last_vector[meta["vectors"][first_vector + local]["job"] - first_job] = local
    free_cycles = [None] * len(jobs)
    for job, local in last_vector.items():
        if local < len(done) and done[local]["free"] is not None and done[local]["free"] < limit:
            free_cycles[job] = done[local]["free"]
    chan_beats = [dict(beat, present=present) for beat, present in
                  zip(beats, trace["chan_present"])]
    predicted = model.channel_handshakes(chan_beats, [meta["jobs"][job]["cfg"] for job in jobs],
                                         free_cycles, after_reset)
    chan_checked = 0
    for index, want in enumerate(predicted):
        got = trace["chan"][index] if index < len(trace["chan"]) else None
        if got is None or (stop is not None and want >= stop and got >= stop):
            break
        if got != want:
            failures.append(f"channel beat {index}: handshake expected in cycle {want} got {got} "
                            f"(presented in cycle {trace['chan_present'][index]})")
        chan_checked += 1
    if stop is None and chan_checked < len(trace["chan"]):
        failures.append(f"only {chan_checked} of {len(trace['chan'])} channel handshakes could "
                        f"be checked")
    return {"failures": failures, "checked": checked, "count": count, "parity": parity,
            "held": held, "chan_checked": chan_checked, "chan_count": len(trace["chan"]),
            "beats": len(pops), "largest": largest}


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
        result = check_epoch(meta, rows, number, epoch)
        parity_text = "parity unknown, " if epoch["parity"] < 0 else ""
        print(f"check_accept: epoch {number}: {result['checked']} of {result['count']} "
              f"acceptances checked against the model ({parity_text}slot parity "
              f"{result['parity']}), conditions held alone {result['held']}")
        print(f"check_accept: epoch {number}: {result['chan_checked']} of {result['chan_count']} "
              f"channel handshakes and {result['beats']} LLR handshakes checked against the "
              f"model, output buffer fill up to {result['largest']}, first beat held by "
              f"tready in cycle {epoch['stall']}")
        for failure in result["failures"][:SHOWN]:
            print(f"FAIL epoch {number} {failure}")
        total_failures += len(result["failures"])
    if total_failures:
        sys.exit(f"check_accept: {total_failures} handshakes differ from the model")
    print("check_accept: PASS")


if __name__ == "__main__":
    main()

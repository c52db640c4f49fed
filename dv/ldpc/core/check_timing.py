#!/usr/bin/env python3
"""Self-checks of the core's timing model: the schedule rules on random cases, the fast sweep
against plain runs, and starts one cycle apart against starts in the same cycle."""
import pathlib
import random
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv/ldpc/model"))

from lsd_ldpc_codes import CODES  # noqa: E402
import lsd_ldpc_timing as timing  # noqa: E402

SEED = 11
CASES = 60
SWEEPS = 6

errors = []


def check(condition, message):
    if not condition and len(errors) < 20:
        errors.append(message)


def layers_of(words):
    """Every layer run, with its slot, reads and writes, in the order of its first read."""
    runs = {}
    for word in words:
        for cycle, iteration, layer, position, column in word.reads:
            runs.setdefault((id(word), iteration, layer), {"word": word, "reads": [],
                                                           "writes": []})
            runs[id(word), iteration, layer]["reads"].append((cycle, position, column))
        for cycle, iteration, layer, position, column in word.writes:
            runs[id(word), iteration, layer]["writes"].append((cycle, position, column))
    return sorted(runs.values(), key=lambda r: r["reads"][0][0])


def check_rules(words, flushes, name):
    """The schedule rules hold on every read and write the model issued."""
    reads = sorted(r[0] for w in words for r in w.reads)
    writes = sorted(r[0] for w in words for r in w.writes)
    check(len(reads) == len(set(reads)), f"{name}: two reads in one cycle")
    check(len(writes) == len(set(writes)), f"{name}: two writes in one cycle")

    runs = layers_of(words)
    cut = lambda cycle: any(f < cycle for f in flushes)  # noqa: E731
    for index, run in enumerate(runs):
        word = run["word"]
        first = run["reads"][0][0]
        last = run["reads"][-1][0]
        epoch = max([f for f in flushes if f < first], default=-1)
        check(first > word.start, f"{name}: read before the start")

        # Reads of a layer in table order, none of another layer in between
        positions = [p for _, p, _ in run["reads"]]
        check(positions == list(range(len(positions))), f"{name}: reads out of order")
        others = [c for c in reads if first < c < last]
        check(len(others) == len(run["reads"]) - 2 or len(run["reads"]) < 2,
              f"{name}: another read inside a layer")

        # Writes in consecutive cycles, in read order, after the layer's reads and the previous
        # layer's writes
        if run["writes"] and not cut(run["writes"][-1][0] + 1):
            cycles = [c for c, _, _ in run["writes"]]
            check([p for _, p, _ in run["writes"]] == positions, f"{name}: write order")
            check(cycles == list(range(cycles[0], cycles[0] + len(cycles))),
                  f"{name}: writes not consecutive")
            check(cycles[0] >= last + timing.READ_TO_WRITE, f"{name}: write before READ_TO_WRITE")
            if index > 0 and runs[index - 1]["writes"] and runs[index - 1]["reads"][0][0] > epoch:
                check(cycles[0] > runs[index - 1]["writes"][-1][0],
                      f"{name}: write phases out of order")

        # State sets
        holding = [r for r in runs[:index] if r["writes"] and r["reads"][0][0] > epoch
                   and r["reads"][0][0] <= first <= r["writes"][-1][0] - 1]
        check(len(holding) < timing.STATE_SETS, f"{name}: more than three state sets")

    # Pending columns: a read of c waits WRITE_TO_READ after the write of the previous read of c
    for word in words:
        last_write = {}
        issues = sorted([(c, 0, col, it, la) for c, it, la, _, col in word.reads] +
                        [(c, 1, col, it, la) for c, it, la, _, col in word.writes])
        read_done = {}
        for cycle, kind, column, iteration, layer in issues:
            if kind == 1:
                last_write[column] = cycle
                read_done[column] = True
            else:
                if column in read_done:
                    check(read_done[column], f"{name}: read of column {column} before its write")
                    check(cycle >= last_write[column] + timing.WRITE_TO_READ,
                          f"{name}: read of column {column} at {cycle} too soon after write "
                          f"{last_write[column]}")
                read_done[column] = False

    # Done, iterations and the early termination wait
    for word in words:
        if word.done is None:
            continue
        check(word.done == word.iteration_ends[-1] + timing.WRITE_TO_DONE, f"{name}: done cycle")
        check(len(word.iteration_ends) == word.iterations, f"{name}: iteration count")
        if word.early_stop:
            for number, end in enumerate(word.iteration_ends[:-1]):
                later = [c for c, it, _, _, _ in word.reads if it == number + 2]
                check(not later or later[0] >= end + timing.WRITE_TO_DONE,
                      f"{name}: early termination wait")


def random_case(rng):
    words = []
    flushes = []
    for slot in range(2):
        cycle = rng.randrange(0, 400)
        for _ in range(rng.randrange(1, 4)):
            code = rng.randrange(len(CODES))
            limit = rng.randrange(1, 16)
            early_stop = rng.random() < 0.5
            criteria = [rng.random() < 0.2 for _ in range(limit)]
            word = timing.Codeword(slot, cycle, code, limit, early_stop, criteria)
            words.append(word)
            cycle += 6000
    if rng.random() < 0.3:
        flushes.append(rng.randrange(200, 3000))
    starts = {w.start for w in words}
    if len(starts) < len(words) or any(f in starts for f in flushes):
        return random_case(rng)
    return words, flushes


def main():
    rng = random.Random(SEED)

    # Rules on random cases
    for number in range(CASES):
        words, flushes = random_case(rng)
        timing.simulate(words, flushes)
        check_rules(words, flushes, f"case {number}")

    # The sweep against plain runs of the same offsets
    for _ in range(SWEEPS):
        code, partner = rng.randrange(len(CODES)), rng.randrange(len(CODES))
        early_stop, partner_early_stop = rng.random() < 0.5, rng.random() < 0.5
        offsets = sorted(rng.sample(range(-400, 400), 80))
        for offset, ends in zip(offsets, timing.sweep(code, partner, offsets, early_stop,
                                                      partner_early_stop)):
            first, _ = timing.paired(code, partner, 15, 15, offset, early_stop,
                                     partner_early_stop)
            check(ends == [e - first.start for e in first.iteration_ends],
                  f"sweep {code} {partner} offset {offset}")

    # Starts one cycle apart schedule like starts in the same cycle
    for code in range(len(CODES)):
        for partner in range(len(CODES)):
            together = timing.paired(code, partner, 8, 8, 0)
            apart = timing.paired(code, partner, 8, 8, 1)
            check([w.done for w in together] == [w.done for w in apart],
                  f"pair {code} {partner}: starts one cycle apart differ")

    if errors:
        print("\n".join(f"FAIL {e}" for e in errors))
        sys.exit(1)
    print(f"PASS timing model: {CASES} random cases, {SWEEPS} sweeps, 144 pairs")


if __name__ == "__main__":
    main()

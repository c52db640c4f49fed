#!/usr/bin/env python3
"""Writes the cycle-by-cycle stimulus and the expected results of the datapath test.

The reads and writes come from the timing model of the core schedule, and the iteration results
and hard decisions from the bit-true model. Usage: gen_datapath.py OUT_FILE SEED CODEWORDS
"""

import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "model"))
import lsd_ldpc_encoder as encoder  # noqa: E402
import lsd_ldpc_model as model  # noqa: E402
import lsd_ldpc_timing as timing  # noqa: E402
from lsd_ldpc_codes import CODES  # noqa: E402

Z_MAX = 81
COLUMNS = 24
STATE_SETS = timing.STATE_SETS
WRITE_TO_RESULT = 7
# Cycles between a decision and the issue register that the datapath sees
ISSUE_DELAY = 1


def edges(code):
    """(layer, position, edge index, column, shift) of every circulant in table order."""
    result = []
    for layer, circulants in enumerate(CODES[code]["layers"]):
        for position, (column, shift) in enumerate(circulants):
            result.append((layer, position, len(result), column, shift))
    return result


def codeword(rng, code):
    """Channel LLRs of a random codeword over a noisy channel, some saturated."""
    info = CODES[code]
    bits = encoder.encode(code, rng.integers(0, 2, info["k"]))
    mean = rng.choice([25, 45, 70])
    llr = np.rint((1 - 2 * bits.astype(np.int32)) * mean + rng.normal(0, 30, info["n"]))
    llr[rng.random(info["n"]) < 0.01] *= 8
    return np.clip(llr, -127, 127).astype(np.int32)


def change_codeword():
    """LLRs of a 648-bit rate-1/2 codeword whose fifth iteration reads even parity in every row
    and still changes a hard decision, which random codewords almost never do. It is trial 150
    of a search over noisy codewords of the four 648-bit codes drawn from seed 1, so we repeat
    the draws of the earlier trials."""
    rng = np.random.default_rng(1)
    for _ in range(151):
        code = int(rng.integers(0, 4))
        bits = encoder.encode(code, rng.integers(0, 2, CODES[code]["k"]))
        mean = rng.uniform(25, 45)
        llr = np.rint((1 - 2 * bits.astype(np.int32)) * mean + rng.normal(0, 30, CODES[code]["n"]))
    return code, np.clip(llr, -127, 127).astype(np.int32)


class Stimulus:
    def __init__(self):
        self.lines = []

    def add(self, cycle, kind, *fields):
        self.lines.append((cycle, kind, fields))

    def write(self, path):
        order = {"L": 0, "R": 1, "W": 2, "B": 3, "E": 4, "F": 5}
        with open(path, "w") as out:
            for cycle, kind, fields in sorted(self.lines, key=lambda x: (x[0], order[x[1]])):
                out.write(" ".join([kind, str(cycle)] + [str(f) for f in fields]) + "\n")
            out.write(f"X {max(c for c, _, _ in self.lines) + 10}\n")


def row_hex(values, width):
    word = 0
    for lane, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (width * lane)
    return f"{word:x}"


def main():
    path, seed, count = sys.argv[1], int(sys.argv[2]), int(sys.argv[3])
    rng = np.random.default_rng(seed)
    stimulus = Stimulus()

    # Codewords of each slot, loaded one row a cycle while the slot is idle and started after
    # their rows. A slot takes its next codeword once the last one's bits have been read.
    plans = [[], []]
    for number in range(count):
        slot = number % 2
        code = int(rng.integers(0, len(CODES)))
        limit = int(rng.integers(1, 5))
        early_stop = bool(rng.integers(0, 2))
        llr = codeword(rng, code)
        if number == 0:
            code, llr = change_codeword()
            limit, early_stop = 6, False
        full = model.decode(code, llr, limit, early_stop=False)
        final = model.decode(code, llr, limit, early_stop=early_stop)
        plans[slot].append((code, limit, early_stop, llr, full.criteria, final))

    # Rounds of one codeword per slot. The second slot loads while the first decodes, and the
    # bits of both are read once both are done, before the next round loads. In the flush round
    # the flush comes while one slot is done and the other still decodes, and only the done
    # slot's bits are read, after the flush.
    words = []
    flushes = []
    begin = 0
    flush_round = 1 if count >= 4 else None
    for round_index in range(max(len(p) for p in plans)):
        load = begin
        added = []
        for slot in range(2):
            if round_index >= len(plans[slot]):
                continue
            code, limit, early_stop, llr, criteria, final = plans[slot][round_index]
            z = CODES[code]["z"]
            for column in range(COLUMNS):
                row = list(llr[z * column:z * (column + 1)]) + [0] * (Z_MAX - z)
                stimulus.add(load + column, "L", slot, column, row_hex(row, 8))
            start = load + COLUMNS + int(rng.integers(0, 4))
            word = timing.Codeword(slot, start, code, limit, early_stop, criteria)
            words.append((word, llr, final))
            added.append(word)
            load = start + int(rng.integers(0, 40))
        timing.simulate([w for w, _, _ in words], flushes)
        if any(w.done is None for w in added):
            raise SystemExit("a codeword did not finish")

        if round_index == flush_round and len(added) == 2:
            first, second = sorted(w.done for w in added)
            flush = first + 1
            if second > first + 3:
                flush += int(rng.integers(0, second - first - 2))
            if flush >= second:
                flush = min(w.start for w in added) + 40
            flushes.append(flush)
            timing.simulate([w for w, _, _ in words], flushes)
            stimulus.add(flush + ISSUE_DELAY, "F")
            added = [w for w in added if w.done is not None]
            read = flush + 2
        else:
            read = max(w.done for w in added) + 1

        # Hard decisions read after done, one column a cycle
        for word in added:
            final = next(f for w, _, f in words if w is word)
            z = CODES[word.code]["z"]
            for column in range(COLUMNS):
                bits = final.bits[z * column:z * (column + 1)]
                stimulus.add(read, "B", word.slot, column, row_hex(bits, 1))
                read += 1
        begin = read + 1

    # State sets in the order the layers are selected, round robin
    layers = []
    for word, _, _ in words:
        first = {}
        for cycle, iteration, layer, position, column in word.reads:
            first.setdefault((iteration, layer), cycle)
        for (iteration, layer), cycle in first.items():
            layers.append((cycle, id(word), iteration, layer))
    layers.sort()
    sets = {(key[1], key[2], key[3]): index % STATE_SETS for index, key in enumerate(layers)}

    for word, _, final in words:
        code = word.code
        length, rate = code // 4, code % 4
        table = edges(code)
        by_layer = {}
        for layer, position, edge, column, shift in table:
            by_layer[(layer, position)] = (edge, column, shift)
        last_layer = len(CODES[code]["layers"]) - 1
        weights = [len(layer) for layer in CODES[code]["layers"]]
        for cycle, iteration, layer, position, column in word.reads:
            edge, table_column, shift = by_layer[(layer, position)]
            assert table_column == column
            last = position == weights[layer] - 1
            stimulus.add(cycle + ISSUE_DELAY, "R", word.slot, length, rate, layer, position, edge,
                         column, shift, sets[(id(word), iteration, layer)], int(position == 0),
                         int(last), int(last and layer == last_layer), int(iteration == 1))
        for cycle, iteration, layer, position, column in word.writes:
            edge, table_column, shift = by_layer[(layer, position)]
            last = position == weights[layer] - 1
            iteration_last = last and layer == last_layer
            stimulus.add(cycle + ISSUE_DELAY, "W", word.slot, length, rate, position, column,
                         shift, sets[(id(word), iteration, layer)], int(last),
                         int(iteration_last))
            dropped = any(cycle + WRITE_TO_RESULT > f for f in flushes if cycle <= f)
            if iteration_last and not dropped:
                stimulus.add(cycle + WRITE_TO_RESULT, "E", word.slot,
                             int(word.criteria[iteration - 1]))
        assert word.done is None or word.iterations == final.iterations

    stimulus.write(path)
    finished = [w for w, _, _ in words if w.done is not None]
    print(f"{len(finished)} codewords finished and {len(words) - len(finished)} flushed, "
          f"{sum(w.iterations for w in finished)} iterations, "
          f"{sum(1 for w in finished for c in w.criteria[:w.iterations] if c)} criteria held, "
          f"flushes in cycles {flushes}")


if __name__ == "__main__":
    main()

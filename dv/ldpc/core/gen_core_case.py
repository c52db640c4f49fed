#!/usr/bin/env python3
"""Writes the stimulus and expected files of one core test from the bit-true and timing models."""
import argparse
import dataclasses
import pathlib
import re
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv/ldpc/model"))

from lsd_ldpc_codes import CODES  # noqa: E402
from lsd_ldpc_encoder import encode  # noqa: E402
import lsd_ldpc_model as model  # noqa: E402
import lsd_ldpc_timing as timing  # noqa: E402

TABLE = ROOT / "doc/ldpc/timing_table.rst"
COLUMNS = 24
LANES = 81
LLR_MAX = 127
LLR_SCALE = 4
FIRST_LOAD = 2
TAIL = 40

# Eb/N0 in dB per rate that leaves a few iterations of work with early termination
MODERATE = {"1_2": 2.2, "2_3": 3.0, "3_4": 3.6, "5_6": 4.4}


@dataclasses.dataclass
class Spec:
    """One codeword of a case, planned in order."""
    slot: int
    code: int
    limit: int
    early_stop: bool
    llr: np.ndarray
    gap: int = 0
    read_delay: int = 0
    shuffle: bool = False
    alone: bool = False
    role: str = None
    flush_after: int = None
    flush_after_done: tuple = None
    flush_at_start: bool = False
    read_order: list = None
    loads: list = None
    start: int = None
    reads: list = None
    result: object = None
    word: object = None


def code_rate(code):
    return CODES[code]["name"].split("_", 1)[1]


def noisy(rng, code, ebn0_db=None):
    """LLRs of a random codeword, BPSK over AWGN, in units of 1/LLR_SCALE."""
    info = CODES[code]
    if ebn0_db is None:
        ebn0_db = MODERATE[code_rate(code)]
    bits = encode(code, rng.integers(0, 2, info["k"]))
    rate = info["k"] / info["n"]
    sigma2 = 1.0 / (2.0 * rate * 10.0 ** (ebn0_db / 10.0))
    received = 1.0 - 2.0 * bits + rng.normal(0.0, np.sqrt(sigma2), info["n"])
    llr = np.rint(LLR_SCALE * 2.0 * received / sigma2)
    return np.clip(llr, -LLR_MAX, LLR_MAX).astype(np.int32)


def noise(rng, code):
    return rng.integers(-LLR_MAX, LLR_MAX + 1, CODES[code]["n"]).astype(np.int32)


def constant(code, value):
    return np.full(CODES[code]["n"], value, dtype=np.int32)


def clean(rng, code, magnitude):
    bits = encode(code, rng.integers(0, 2, CODES[code]["k"]))
    return (magnitude * (1 - 2 * bits.astype(np.int32))).astype(np.int32)


def random_signs(rng, code, magnitude):
    return (magnitude * rng.choice([-1, 1], CODES[code]["n"])).astype(np.int32)


# Suites

def suite_codes(rng):
    specs = []
    for code in range(len(CODES)):
        limit = int(rng.integers(8, 16))
        specs.append(Spec(0, code, limit, True, noisy(rng, code)))
        specs.append(Spec(1, code, limit, bool(code % 2), noisy(rng, code)))
        specs.append(Spec(int(rng.integers(0, 2)), code, 8, True, noisy(rng, code), alone=True))
    return specs


def suite_layers(rng):
    specs = []
    pairs = [(10, 8), (8, 0), (0, 4), (4, 8), (11, 8), (8, 11), (3, 0), (7, 4), (11, 0), (0, 11)]
    for number, (first, second) in enumerate(pairs):
        early_stop = number % 3 == 2
        specs.append(Spec(0, first, 8, early_stop, noisy(rng, first)))
        specs.append(Spec(1, second, 8, early_stop, noisy(rng, second),
                          gap=int(rng.integers(0, 60))))
    return specs


def suite_early(rng):
    specs = []
    codes = [8, 11, 1, 6]
    for number, code in enumerate(codes):
        for limit in (1, 8, 15):
            for early_stop in (False, True):
                slot = (number + limit) % 2
                specs.append(Spec(slot, code, limit, early_stop, noisy(rng, code),
                                  gap=int(rng.integers(0, 40))))
    for code in (8, 3, 9):
        specs.append(Spec(0, code, 15, True, noise(rng, code)))
        specs.append(Spec(1, code, 15, False, noise(rng, code)))
        specs.append(Spec(0, code, 15, True, noisy(rng, code, 6.0)))
    return specs


def suite_extremes(rng):
    specs = []
    number = 0
    for code in (0, 3, 8, 11, 5):
        cases = [constant(code, 0), constant(code, LLR_MAX), constant(code, -LLR_MAX),
                 random_signs(rng, code, LLR_MAX), clean(rng, code, LLR_MAX),
                 clean(rng, code, 40), random_signs(rng, code, 20)]
        for llr in cases:
            limit = (4, 8, 15)[number % 3]
            specs.append(Spec(number % 2, code, limit, number % 2 == 0, llr))
            number += 1
    return specs


def suite_random(rng, count=100):
    specs = []
    for _ in range(count):
        code = int(rng.integers(0, len(CODES)))
        kind = rng.random()
        if kind < 0.1:
            llr = noise(rng, code)
        else:
            llr = noisy(rng, code, MODERATE[code_rate(code)] + rng.uniform(-0.5, 1.5))
        specs.append(Spec(int(rng.integers(0, 2)), code, int(rng.integers(1, 16)),
                          bool(rng.integers(0, 2)), llr, gap=int(rng.integers(0, 300)),
                          read_delay=int(rng.integers(0, 200)), shuffle=True))
    return specs


def suite_flush(rng):
    specs = []

    # Both slots decoding, flushed, new codewords loaded from the next cycle
    for round_ in range(3):
        for slot in (0, 1):
            code = int(rng.integers(0, len(CODES)))
            specs.append(Spec(slot, code, 15, False, noisy(rng, code),
                              gap=int(rng.integers(0, 30))))
        specs[-1].flush_after = int(rng.integers(50, 600))
        for slot in (0, 1):
            code = int(rng.integers(0, len(CODES)))
            specs.append(Spec(slot, code, 8, bool(round_ % 2), noisy(rng, code),
                              gap=int(rng.integers(0, 30)), shuffle=True))

    # One slot decoding and a start in the flush cycle, which is ignored
    specs.append(Spec(0, 8, 15, False, noisy(rng, 8), alone=True))
    specs.append(Spec(1, 11, 8, False, noisy(rng, 11), flush_at_start=True))
    specs.append(Spec(1, 11, 8, True, noisy(rng, 11)))
    specs.append(Spec(0, 2, 8, True, noisy(rng, 2)))

    # A flush while a finished slot is being read, its bits stay
    specs.append(Spec(0, 4, 2, False, noisy(rng, 4), alone=True))
    specs.append(Spec(1, 9, 15, False, noisy(rng, 9), flush_after_done=(1, 10)))
    specs.append(Spec(0, 7, 3, True, noisy(rng, 7)))
    specs.append(Spec(1, 1, 5, False, noisy(rng, 1)))

    # A flush in the cycle of a done, which is still reported
    specs.append(Spec(0, 6, 2, False, noisy(rng, 6), alone=True))
    specs.append(Spec(1, 10, 15, True, noisy(rng, 10), flush_after_done=(1, 0)))
    specs.append(Spec(1, 3, 6, True, noisy(rng, 3)))

    # A flush in the cycle after a start, before the first layer ends
    specs.append(Spec(0, 8, 15, False, noisy(rng, 8), alone=True, flush_after=1))
    specs.append(Spec(0, 8, 4, True, noisy(rng, 8), shuffle=True))
    specs.append(Spec(1, 0, 4, True, noisy(rng, 0), gap=5))
    return specs


def suite_table(rng):
    """Lone slots and pairs whose done cycles the timing table gives."""
    specs = []
    for code in range(len(CODES)):
        limit = 8 if code % 3 else 15
        specs.append(Spec(code % 2, code, limit, False, noisy(rng, code), alone=True,
                          role="alone"))
    pairs = [(8, 8), (9, 9), (10, 10), (11, 11), (0, 0), (3, 3), (8, 11), (11, 8), (4, 2)]
    for first, second in pairs:
        specs.append(Spec(0, first, 8, False, noisy(rng, first), alone=True, role="pair"))
        specs.append(Spec(1, second, 8, False, noisy(rng, second), role="partner"))
    return specs


SUITES = {
    "codes": suite_codes,
    "layers": suite_layers,
    "early": suite_early,
    "extremes": suite_extremes,
    "random": suite_random,
    "flush": suite_flush,
    "table": suite_table,
}


# Planning

class Planner:
    """Places loads, starts, flushes and hard decision reads on the core's ports in the order of
    the specs, with the done cycles of the timing model."""

    def __init__(self, specs):
        self.specs = specs
        self.flushes = []

    def simulate(self, count):
        timing.simulate([s.word for s in self.specs[:count]], self.flushes, record=False)

    def free_after(self, spec):
        """First cycle a slot can take rows after this codeword. Reads are placed in the order
        of their wanted cycles, and at most one window of the other slot is in the way."""
        if spec.word.done is None:
            return max(f for f in self.flushes if f >= spec.start) + 1
        return spec.word.done + spec.read_delay + 2 * COLUMNS

    def plan(self, rng):
        load_free = FIRST_LOAD
        last_start = -1
        previous = {}
        for index, spec in enumerate(self.specs):
            spec.read_order = list(range(COLUMNS))
            if spec.shuffle:
                rng.shuffle(spec.read_order)
            earliest = load_free

            # A slot takes new rows after its previous codeword was read or flushed
            if spec.alone or spec.slot in previous:
                self.simulate(index)
            if spec.slot in previous:
                earliest = max(earliest, self.free_after(previous[spec.slot]))
            if spec.alone:
                for other in self.specs[:index]:
                    earliest = max(earliest, self.free_after(other))

            # Rows one a cycle, then the start; the first of a pair leaves room for the second
            load_order = list(range(COLUMNS))
            if spec.shuffle:
                rng.shuffle(load_order)
            spec.loads = [(earliest + i, column) for i, column in enumerate(load_order)]
            load_free = earliest + COLUMNS
            if spec.role == "pair":
                spec.start = max(load_free + COLUMNS, last_start + 1)
            else:
                spec.start = max(load_free + spec.gap, last_start + 1)
            last_start = spec.start
            spec.word = timing.Codeword(spec.slot, spec.start, spec.code, spec.limit,
                                        spec.early_stop, spec.result.criteria)
            previous[spec.slot] = spec

            # Flushes
            flush = None
            if spec.flush_at_start:
                flush = spec.start
            if spec.flush_after is not None:
                flush = spec.start + spec.flush_after
            if spec.flush_after_done is not None:
                self.simulate(index + 1)
                back, delay = spec.flush_after_done
                flush = self.specs[index - back].word.done + delay
            if flush is not None:
                self.flushes.append(flush)
                load_free = max(load_free, flush + 1)
                last_start = max(last_start, flush)

        # Reads in the order of their wanted cycles on the one read port
        self.simulate(len(self.specs))
        port = 0
        finished = [s for s in self.specs if s.word.done is not None]
        for spec in sorted(finished, key=lambda s: s.word.done + s.read_delay):
            begin = max(spec.word.done + spec.read_delay, port)
            spec.reads = [(begin + i, column) for i, column in enumerate(spec.read_order)]
            port = begin + COLUMNS

        # No rows or start wait across a flush, other than the start it drops
        for spec in self.specs:
            for flush in self.flushes:
                if spec.loads[0][0] <= flush < spec.start or \
                        (flush == spec.start and not spec.flush_at_start):
                    raise SystemExit(f"flush in cycle {flush} inside the loads of a codeword")

        # Every read comes before the next rows of its slot
        for index, spec in enumerate(self.specs):
            later = [s for s in self.specs[index + 1:] if s.slot == spec.slot]
            if spec.reads and later and spec.reads[-1][0] >= later[0].loads[0][0]:
                raise SystemExit(f"codeword {index}: reads run into the next rows")


def check_iterations(spec):
    word = spec.word
    if word.done is None:
        return
    if word.iterations != spec.result.iterations:
        raise SystemExit(f"codeword of slot {spec.slot}: timing model ran {word.iterations} "
                         f"iterations, bit-true model {spec.result.iterations}")


def table_figures():
    """Start to done times of the committed timing table: per code alone at each limit, and
    per pair of codes started together."""
    text = TABLE.read_text().splitlines()
    names = [f"{int(c['name'].split('_')[0]):,} {c['name'].split('_')[1]}/"
             f"{c['name'].split('_')[2]}" for c in CODES]

    def rows(title):
        begin = text.index(title)
        rules = [i for i in range(begin, len(text)) if re.fullmatch(r"[= ]+", text[i] or "x")]
        body = text[rules[1] + 1:rules[2]]
        return [re.split(r"\s{2,}", line.strip()) for line in body]

    alone = {}
    for row in rows("Slot alone"):
        code = names.index(f"{row[0]} {row[1]}")
        first, later = int(row[2]), int(row[3])
        alone[code] = lambda limit, a=first, b=later: a + (limit - 1) * b + timing.WRITE_TO_DONE
    pairs = {}
    for row in rows("Two slots started together"):
        code = names.index(f"{row[0]} {row[1]}")
        for partner, value in enumerate(row[2:]):
            pairs[code, partner] = int(value)
    return alone, pairs


def check_table(specs):
    """The done cycles of the table suite are the table's figures."""
    alone, pairs = table_figures()
    for index, spec in enumerate(specs):
        word = spec.word
        if spec.role == "alone":
            expected = alone[spec.code](spec.limit)
            what = f"code {spec.code} alone"
        elif spec.role == "pair":
            expected = pairs[spec.code, specs[index + 1].code]
            what = f"code {spec.code} beside {specs[index + 1].code}"
        else:
            continue
        if word.done - word.start != expected:
            raise SystemExit(f"{what}: model {word.done - word.start}, table {expected}")


def write_files(specs, flushes, directory):
    directory.mkdir(parents=True, exist_ok=True)
    events = []
    for number, spec in enumerate(specs):
        z = CODES[spec.code]["z"]
        for cycle, column in spec.loads:
            row = [0] * LANES
            row[:z] = [int(v) for v in spec.llr[z * column:z * (column + 1)]]
            events.append((cycle, 0, f"L {cycle} {spec.slot} {column} " + " ".join(map(str, row))))
        events.append((spec.start, 1, f"S {spec.start} {spec.slot} {spec.code} {spec.limit} "
                                      f"{int(spec.early_stop)} {number}"))
        for cycle, column in spec.reads or []:
            events.append((cycle, 2, f"R {cycle} {spec.slot} {column} {number}"))
    for cycle in flushes:
        events.append((cycle, 3, f"F {cycle}"))
    events.sort(key=lambda e: (e[0], e[1]))
    last = max([e[0] for e in events] + [s.word.done or 0 for s in specs])
    lines = [e[2] for e in events] + [f"E {last + TAIL}"]
    (directory / "stimulus.txt").write_text("\n".join(lines) + "\n")

    lines = [f"N {len(specs)}"]
    for number, spec in enumerate(specs):
        word = spec.word
        z = CODES[spec.code]["z"]
        done = -1 if word.done is None else word.done
        lines.append(f"C {number} {spec.slot} {spec.code} {z} {done} "
                     f"{int(spec.result.criterion)} {spec.result.iterations}")
        bits = spec.result.bits
        for column in range(COLUMNS):
            value = 0
            for lane in range(z):
                value |= int(bits[z * column + lane]) << lane
            lines.append(f"B {number} {column} {value:021x}")
    (directory / "expected.txt").write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--suite", choices=sorted(SUITES), required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True, help="folder of the two files")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    specs = SUITES[args.suite](rng)
    for spec in specs:
        spec.result = model.decode(spec.code, spec.llr, spec.limit, spec.early_stop)
    planner = Planner(specs)
    planner.plan(rng)
    for spec in specs:
        check_iterations(spec)
    if args.suite == "table":
        check_table(specs)
    write_files(specs, planner.flushes, pathlib.Path(args.out))

    done = sum(s.word.done is not None for s in specs)
    iterations = [s.result.iterations for s in specs if s.word.done is not None]
    print(f"{args.suite}: {len(specs)} codewords, {done} done, {len(planner.flushes)} flushes, "
          f"iterations {min(iterations)} to {max(iterations)}, "
          f"criterion failed {sum(not s.result.criterion for s in specs)}")


if __name__ == "__main__":
    main()

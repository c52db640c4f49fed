#!/usr/bin/env python3
"""Shows with the core's timing model that the sequencer's three-state-set stall never delays a
first read with the twelve 802.11 codes. Fails when it does, or when the search cannot vouch for
the start window it used."""
import argparse
import pathlib
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv/ldpc/model"))

from lsd_ldpc_codes import CODES  # noqa: E402
import lsd_ldpc_timing as timing  # noqa: E402

# No limit of its own. Every codeword can end after any of its iterations, because the search
# branches there, so every limit from 1 up and every early criterion is included.
ENDLESS = 1 << 20

# A slot is idle from its done cycle, and a new codeword's rows are loaded one a cycle before its
# start, so the start comes at least this many cycles after the done
LOAD_CYCLES = 24


class Search:
    def __init__(self, restarts):
        self.seen = set()
        self.restarts = restarts
        self.restart_seen = set()
        self.selections = 0
        self.failures = []

    def state(self, core):
        """Everything that decides the later cycles, relative to the next selection, with the
        iteration counts left out."""
        _, parts = core.key()
        flags = tuple(None if slot.word is None else slot.word.early_stop for slot in core.slots)
        return parts, flags

    def check(self, core, case):
        """The stall binds when the third most recent layer still holds its set at the cycle in
        which the next layer could issue its first read."""
        selection = core.next_selection()
        if selection < timing.NEVER and core.last_writes[-timing.STATE_SETS] > selection:
            if len(self.failures) < 20:
                self.failures.append(f"{case}: a first read at cycle {selection} waits for a state "
                                     f"set until {core.last_writes[-timing.STATE_SETS]}")
            return False
        return True

    def run(self, core, case):
        """Every selection from this core on, with a branch at each iteration end in which the
        codeword ends there. A state seen before has had its whole future searched."""
        stack = [core]
        while stack:
            core = stack.pop()
            while True:
                idle = all(slot.word is None and not slot.queue for slot in core.slots)
                if idle:
                    break
                if not any(slot.queue for slot in core.slots):
                    key = self.state(core)
                    if key in self.seen:
                        break
                    self.seen.add(key)
                self.check(core, case)
                before = {id(slot.word): len(slot.word.iteration_ends)
                          for slot in core.slots if slot.word is not None}
                if not core.select():
                    break
                self.selections += 1
                for index, slot in enumerate(core.slots):
                    word = slot.word
                    if word is None or len(word.iteration_ends) == before.get(id(word), 0):
                        continue
                    ended = core.clone()
                    result = word.iteration_ends[-1] + timing.WRITE_TO_DONE
                    ended.slots[index].word = None
                    ended.slots[index].ready = result
                    stack.append(ended)
                    if self.restarts:
                        stack.extend(self.restart(ended, index, result, case))

    def restart(self, core, index, result, case):
        """A new codeword of every code and setting in the slot that just ended, started at every
        cycle from the first possible one over one iteration of the other slot alone."""
        other = core.slots[1 - index].word
        if other is None:
            return []
        span = period(other.code, other.early_stop)
        lone = core.clone()
        starts = []
        first = result + LOAD_CYCLES
        for start in range(first, first + span + 1):
            while lone.next_selection() <= start:
                self.check(lone, case)
                if not lone.select():
                    break
            if lone.slots[1 - index].word is None:
                break
            key = (self.state(lone), start - lone.cycle, index)
            if key in self.restart_seen:
                continue
            self.restart_seen.add(key)
            for code in range(len(CODES)):
                for early_stop in (False, True):
                    twin = lone.clone()
                    twin.slots[index].queue.append(
                        timing.Codeword(index, start, code, ENDLESS, early_stop))
                    starts.append(twin)
        return starts


PERIODS = {}


def period(code, early_stop):
    """Cycles of one iteration of a slot alone, past the first."""
    if (code, early_stop) not in PERIODS:
        ends = timing.alone(code, 4, early_stop).iteration_ends
        PERIODS[code, early_stop] = ends[3] - ends[2]
    return PERIODS[code, early_stop]


def lone_core(code, early_stop, slot):
    word = timing.Codeword(slot, 0, code, ENDLESS, early_stop)
    return timing._Core([word], 0, record=False)


def window(code, early_stop):
    """Start offsets that give the partner every phase of a slot alone: the slot's first three
    iterations, provided that its selections repeat from the third iteration on. Returns None
    when they do not."""
    core = lone_core(code, early_stop, 0)
    word = core.slots[0].word or core.slots[0].queue[0]
    keys = {}
    while len(word.iteration_ends) < 5:
        iterations, parts = core.key()
        if core.slots[0].word is not None and core.slots[0].layer == 0:
            keys[iterations[0]] = parts
        core.select()
        word = core.slots[0].word
    if keys.get(3) != keys.get(4):
        return None
    return word.iteration_ends[2] + timing.WRITE_TO_DONE


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--no-restarts", action="store_true",
                        help="leave out new codewords in a slot that ended beside a running one")
    parser.add_argument("--codes", type=int, nargs="*", default=list(range(len(CODES))))
    args = parser.parse_args()
    begin = time.time()
    search = Search(not args.no_restarts)
    codes = args.codes
    settings = (False, True)
    errors = []

    # Each code alone
    for code in codes:
        for early_stop in settings:
            search.run(lone_core(code, early_stop, 0), f"{CODES[code]['name']} alone")

    # Every ordered pair of codes, the second started at every offset of the window after the
    # first, in either slot
    spans = {}
    for code in codes:
        for early_stop in settings:
            spans[code, early_stop] = window(code, early_stop)
            if spans[code, early_stop] is None:
                errors.append(f"{CODES[code]['name']} alone does not repeat from its third "
                              f"iteration, so the start window is too short")
    pairs = 0
    for first in codes:
        for first_stop in settings:
            span = spans[first, first_stop]
            if span is None:
                continue
            for first_slot in (0, 1):
                lone = lone_core(first, first_stop, first_slot)
                cores = []
                for offset in range(0, span + 1):
                    while lone.next_selection() <= offset:
                        search.check(lone, f"{CODES[first]['name']} alone")
                        lone.select()
                    cores.append((offset, lone.clone()))
                for second in codes:
                    for second_stop in settings:
                        case = (f"{CODES[first]['name']} (early termination {int(first_stop)}) "
                                f"in slot {first_slot}, {CODES[second]['name']} (early "
                                f"termination {int(second_stop)})")
                        for offset, core in cores:
                            twin = core.clone()
                            twin.slots[1 - first_slot].queue.append(
                                timing.Codeword(1 - first_slot, offset, second, ENDLESS,
                                                second_stop))
                            search.run(twin, f"{case} started {offset} cycles later")
                        pairs += 1

    errors += search.failures

    # The same search with two state sets must find the stall, or it could not see one at all
    sets = timing.STATE_SETS
    timing.STATE_SETS = 2
    control = Search(False)
    for code in codes:
        core = lone_core(code, False, 0)
        core.slots[1].queue.append(timing.Codeword(1, 1, code, ENDLESS, False))
        control.run(core, "control")
    timing.STATE_SETS = sets
    if not control.failures:
        errors.append("control: with two state sets the search found no stall")

    seconds = time.time() - begin
    if errors:
        print("\n".join(f"FAIL {e}" for e in errors))
        return 1
    print(f"PASS state-set stall never binds: {len(codes)} codes alone, {pairs} ordered pairs "
          f"by slot and early-termination setting at every start offset of their window, "
          f"every iteration limit, {'with' if search.restarts else 'without'} new codewords "
          f"beside a running one; {len(search.seen)} states, {search.selections} selections, "
          f"{seconds:.0f} s; with two state sets the stall binds in the control")
    return 0


if __name__ == "__main__":
    sys.exit(main())

"""Cycle model of the core schedule: read, write and done cycles of one core with two slots."""
import copy
import dataclasses
import pathlib
import re

from lsd_ldpc_codes import CODES

PACKAGE = pathlib.Path(__file__).resolve().parents[3] / "rtl/ldpc/lsd_ldpc_pkg.sv"
SLOTS = 2
NEVER = 1 << 60


def package_constant(name):
    text = PACKAGE.read_text()
    match = re.search(r"localparam\s+int(?:\s+unsigned)?\s+" + name + r"\s*=\s*(\d+)\s*;", text)
    if not match:
        raise ValueError(f"{name} not found in the package")
    return int(match.group(1))


READ_TO_WRITE = package_constant("READ_TO_WRITE")
WRITE_TO_READ = package_constant("WRITE_TO_READ")
WRITE_TO_DONE = package_constant("WRITE_TO_DONE")
STATE_SETS = package_constant("STATE_SETS")


@dataclasses.dataclass
class Codeword:
    """One codeword of a slot. simulate() fills in the fields after criteria."""
    slot: int
    start: int
    code: int
    limit: int
    early_stop: bool = False
    criteria: list = None
    done: int = None
    iterations: int = None
    criterion: bool = None
    iteration_ends: list = dataclasses.field(default_factory=list)
    reads: list = dataclasses.field(default_factory=list)
    writes: list = dataclasses.field(default_factory=list)


class _Slot:
    def __init__(self, ready):
        self.queue = []
        self.word = None
        self.ready = ready
        self.iteration = 1
        self.layer = 0
        self.pending = {}


def _copy_word(word):
    return dataclasses.replace(word, iteration_ends=list(word.iteration_ends),
                               reads=list(word.reads), writes=list(word.writes))


class _Core:
    """The sequencer from a reset or flush in cycle begin - 1. Every call of select() picks one
    layer and issues its reads and writes, up to the horizon, the cycle of the next flush."""

    def __init__(self, words, begin, horizon=NEVER, record=True):
        self.slots = [_Slot(begin - 1) for _ in range(SLOTS)]
        for word in sorted(words, key=lambda w: w.start):
            self.slots[word.slot].queue.append(word)
        self.horizon = horizon
        self.record = record
        self.write_free = begin
        self.last_writes = [begin - 1] * STATE_SETS
        self.last_slot = 1
        self.cycle = begin
        self.recent = []

    def key(self):
        """The iteration of each slot, and the rest of the state that decides every later
        cycle, relative to the next selection. The layers whose writes still hold a column
        pending give the pending columns and the state sets."""
        now = self.cycle
        self.recent = [r for r in self.recent if r[4] + WRITE_TO_READ > now]
        iterations = []
        parts = [self.last_slot, max(self.write_free - now, READ_TO_WRITE),
                 tuple((slot, code, layer, first - now) for slot, code, layer, first, _ in
                       self.recent)]
        for slot in self.slots:
            if slot.word is None:
                iterations.append(None)
                parts.append(None)
                continue
            iterations.append(slot.iteration)
            parts += [slot.word.code, slot.layer, max(slot.ready - now, 0)]
        return tuple(iterations), tuple(parts)

    def clone(self):
        """A copy of the core and of its codewords, which later selections change."""
        other = copy.copy(self)
        other.last_writes = list(self.last_writes)
        other.recent = list(self.recent)
        other.slots = []
        for slot in self.slots:
            twin = copy.copy(slot)
            twin.pending = dict(slot.pending)
            twin.queue = [_copy_word(w) for w in slot.queue]
            twin.word = None if slot.word is None else _copy_word(slot.word)
            other.slots.append(twin)
        return other

    def shift(self, cycles, iterations):
        """Moves the state on by whole periods of a repeating schedule."""
        self.cycle += cycles
        self.write_free += cycles
        self.last_writes = [w + cycles for w in self.last_writes]
        self.recent = [(s, c, l, f + cycles, w + cycles) for s, c, l, f, w in self.recent]
        for slot, step in zip(self.slots, iterations):
            if slot.word is None:
                continue
            slot.iteration += step
            slot.ready += cycles
            for column in slot.pending:
                slot.pending[column] += cycles

    def next_selection(self):
        """The cycle of the next selection among the codewords started so far."""
        cycle = NEVER
        for slot in self.slots:
            if slot.word is not None:
                cycle = min(cycle, max(self.cycle, slot.ready))
            elif slot.queue:
                cycle = min(cycle, max(self.cycle, slot.queue[0].start + 1))
        return cycle

    def select(self):
        """Runs one layer. Returns False when no layer is left before the horizon."""
        slots = self.slots

        # Earliest cycle each slot can be selected
        ready = [NEVER] * SLOTS
        for index, slot in enumerate(slots):
            if slot.word is None and slot.queue:
                word = slot.queue.pop(0)
                if word.start <= slot.ready:
                    raise ValueError(f"slot {index} started in cycle {word.start} while busy")
                slot.word = word
                slot.iteration = 1
                slot.layer = 0
                slot.ready = word.start + 1
            if slot.word is not None:
                ready[index] = max(self.cycle, slot.ready)

        # Selection, the other slot first
        selected = min(ready)
        if selected == NEVER or selected > self.horizon:
            return False
        index = 1 - self.last_slot
        if ready[index] != selected:
            index = self.last_slot
        slot = slots[index]
        word = slot.word
        self.last_slot = index
        layers = CODES[word.code]["layers"]
        circulants = layers[slot.layer]
        pending = slot.pending

        # Reads in table order, stalled by pending columns and, for the first, by the state sets
        issue = max(selected, self.last_writes[-STATE_SETS])
        for position, (column, _shift) in enumerate(circulants):
            until = pending.get(column, -1)
            if until >= issue:
                issue = until + 1
            if issue > self.horizon:
                return False
            if self.record:
                word.reads.append((issue, slot.iteration, slot.layer, position, column))
            pending[column] = NEVER
            issue += 1
        last_read = issue - 1

        # Writes in read order, after the previous layer's write phase
        first_write = max(last_read + READ_TO_WRITE, self.write_free)
        for position, (column, _shift) in enumerate(circulants):
            write = first_write + position
            pending[column] = write + WRITE_TO_READ - 1
            if self.record and write <= self.horizon:
                word.writes.append((write, slot.iteration, slot.layer, position, column))
        last_write = first_write + len(circulants) - 1
        self.recent.append((index, word.code, slot.layer, first_write, last_write))
        self.write_free = last_write + 1
        self.last_writes = self.last_writes[1:] + [last_write]
        self.cycle = last_read + 1

        # Iteration end, result and done
        slot.layer += 1
        if slot.layer == len(layers):
            word.iteration_ends.append(last_write)
            result = last_write + WRITE_TO_DONE
            held = bool(word.criteria[slot.iteration - 1]) if word.criteria else None
            if slot.iteration == word.limit or (word.early_stop and held):
                if result <= self.horizon:
                    word.done = result
                    word.iterations = slot.iteration
                    word.criterion = held
                slot.word = None
                slot.ready = result
            else:
                if word.early_stop:
                    slot.ready = result
                slot.iteration += 1
                slot.layer = 0
        return True


def _clear(word):
    word.done = word.iterations = word.criterion = None
    word.iteration_ends = []
    word.reads = []
    word.writes = []


def simulate(words, flushes=(), record=True):
    """Fills in the done cycle, status and, with record, the read and write issues (cycle,
    iteration, layer, position, column) of every codeword. A codeword started in a flush cycle
    or still decoding at a flush has no done."""
    for word in words:
        _clear(word)
    bounds = [-1] + sorted(flushes) + [NEVER]
    for begin, end in zip(bounds[:-1], bounds[1:]):
        core = _Core([w for w in words if begin < w.start < end], begin + 1, end, record)
        while core.select():
            pass
    return words


def alone(code, limit=15, early_stop=False, criteria=None):
    """A slot alone, started in cycle 0."""
    word = Codeword(0, 0, code, limit, early_stop, criteria)
    simulate([word], record=False)
    return word


def paired(code, partner, limit=8, partner_limit=8, offset=0, early_stop=False,
           partner_early_stop=False):
    """A codeword in slot 0 and a partner in slot 1 started offset cycles later (earlier when
    negative), the first start in cycle 0. Without criteria, early termination runs to the
    limit."""
    first = Codeword(0, max(0, -offset), code, limit, early_stop)
    second = Codeword(1, max(0, offset), partner, partner_limit, partner_early_stop)
    simulate([first, second], record=False)
    return first, second


def _periods(before, after, limits):
    """How many more periods of a repeating schedule pass no iteration limit."""
    skip = NEVER
    for old, new, limit in zip(before, after, limits):
        if new is None:
            continue
        if new == old:
            return 0
        skip = min(skip, (limit - new) // (new - old) - 1)
    return max(skip, 0)


def sweep(code, partner, offsets, early_stop, partner_early_stop, partner_limit=15):
    """Iteration end cycles of a codeword in slot 0 run to the limit of 15, relative to its
    start, beside a partner in slot 1 started at each of the offsets. A limit L stops the
    codeword after the same first L iteration ends."""
    seen = {}
    lone = {}
    results = {}
    for offset in sorted(set(offsets), key=abs):
        # The earlier codeword alone up to the later start, kept from the previous offset
        if offset >= 0:
            later = Codeword(1, offset, partner, partner_limit, partner_early_stop)
            if "first" not in lone:
                word = Codeword(0, 0, code, 15, early_stop)
                lone["first"] = _Core([word], 0, record=False)
            core = lone["first"]
        else:
            later = Codeword(0, -offset, code, 15, early_stop)
            if "second" not in lone:
                word = Codeword(1, 0, partner, partner_limit, partner_early_stop)
                lone["second"] = _Core([word], 0, record=False)
            core = lone["second"]
        while core.next_selection() <= later.start:
            core.select()
        core = core.clone()
        core.slots[later.slot].queue.append(later)
        if offset >= 0:
            first = core.slots[0].word or core.slots[0].queue[0]
        else:
            first = later

        # Runs that reach a state seen in an earlier run take the rest of their ends from it,
        # and a run whose state repeats skips the periods that stay clear of both limits
        visited = []
        periods = {}
        ends = first.iteration_ends
        while first.done is None:
            if not core.slots[0].queue and not core.slots[1].queue:
                iterations, state = core.key()
                known = seen.get((iterations, state))
                if known is not None:
                    ends.extend(core.cycle + end for end in known)
                    break
                visited.append(((iterations, state), core.cycle, len(ends)))
                earlier = periods.get(state)
                periods[state] = (core.cycle, len(ends), iterations)
                if earlier is not None:
                    skip = _periods(earlier[2], iterations, (15, partner_limit))
                    if skip > 0:
                        cycles = core.cycle - earlier[0]
                        period = ends[earlier[1]:]
                        for count in range(1, skip + 1):
                            ends.extend(end + count * cycles for end in period)
                        steps = [0 if i is None else i - j for i, j in zip(iterations, earlier[2])]
                        core.shift(skip * cycles, [skip * step for step in steps])
                        periods = {}
                        continue
            if not core.select():
                raise RuntimeError("codeword never finished")
        for key, cycle, count in visited:
            seen[key] = tuple(end - cycle for end in ends[count:])
        results[offset] = [end - first.start for end in ends]
    return [results[offset] for offset in offsets]

#!/usr/bin/env python3
"""Stimulus and expected items for the decoder's input-unit testbench.

The rate matching and the framing rules are written here directly from the interface and design
documents, one codeword bit at a time, and share nothing with the RTL or the decoder's models.
"""
import argparse
import random

LANES = 32
ROWS = 24
Z_MAX = 81
Z_OF_LENGTH = (27, 54, 81)
INFO_COLUMNS = (12, 16, 18, 20)


def dims(length, rate):
    z = Z_OF_LENGTH[length]
    return z, ROWS * z, INFO_COLUMNS[rate] * z


class Entry:
    def __init__(self, length, rate, limit, early, codewords, shorten, puncture, repeat):
        self.length = length
        self.rate = rate
        self.limit = limit
        self.early = early
        self.codewords = codewords
        self.shorten = shorten  # (base, extra)
        self.puncture = puncture
        self.repeat = repeat

    def line(self, index):
        return "W %d %d %d %d %d %d %d %d %d %d %d %d" % (
            index, self.length, self.rate, self.limit, self.early, self.codewords,
            self.shorten[0], self.shorten[1], self.puncture[0], self.puncture[1],
            self.repeat[0], self.repeat[1])

    def refused(self):
        if self.length == 3 or self.codewords == 0 or self.limit == 0:
            return True
        _, n, k = dims(self.length, self.rate)
        s_max = self.shorten[0] + (self.shorten[1] != 0)
        p_max = self.puncture[0] + (self.puncture[1] != 0)
        r_max = self.repeat[0] + (self.repeat[1] != 0)
        return s_max >= k or p_max > n - k or (p_max > 0 and r_max > 0)

    def counts(self, q):
        s = self.shorten[0] + (q < self.shorten[1])
        p = self.puncture[0] + (q < self.puncture[1])
        r = self.repeat[0] + (q < self.repeat[1])
        return s, p, r

    def received_length(self, q):
        _, n, _ = dims(self.length, self.rate)
        s, p, r = self.counts(q)
        return n - s - p + r


def saturate(value):
    return max(-127, min(127, value))


def channel_llrs(entry, q, received):
    """Codeword-order channel LLRs of codeword q from its received LLRs."""
    _, n, k = dims(entry.length, entry.rate)
    s, p, r = entry.counts(q)
    t_len = n - s - p
    assert len(received) == t_len + r
    received = [max(-127, v) for v in received]
    llr = [0] * n
    for bit in range(n):
        if bit < k - s:
            llr[bit] = received[bit]
        elif bit < k:
            llr[bit] = 127
        elif bit < n - p:
            llr[bit] = received[bit - s]
        else:
            llr[bit] = 0
    for u in range(r):
        t = u % t_len
        bit = t if t < k - s else t + s
        llr[bit] = saturate(llr[bit] + received[t_len + u])
    return llr


def rows_of(entry, llr):
    z, _, _ = dims(entry.length, entry.rate)
    rows = []
    for c in range(ROWS):
        lanes = llr[c * z:(c + 1) * z] + [0] * (Z_MAX - z)
        rows.append("".join("%02x" % (v & 0xFF) for v in reversed(lanes)))
    return rows


class Beat:
    def __init__(self, values, first, last, job, gap):
        self.values = values
        self.first = first
        self.last = last
        self.job = job
        self.gap = gap


class Reference:
    """The framing rules and outcomes of the interface document, beat by beat."""

    def __init__(self):
        self.items = []
        self.framing = 0
        self.config = 0
        self.state = "idle"
        self.run = False

    def flush(self, keep, framing=0, config=0):
        """FLUSH once the first keep items have been claimed: the rest and the open job go, with
        the error counts that it drops because they were not yet made."""
        del self.items[keep:]
        self.state = "idle"
        self.run = False
        self.framing -= framing
        self.config -= config

    def marker(self, framing, config):
        self.items.append(("M", self.job, framing, config))

    def beat(self, beat, entry):
        while True:
            if self.state == "idle":
                if not beat.first:
                    if not self.run:
                        self.framing += 1
                    self.run = not beat.last
                    return
                self.run = False
                self.entry = entry
                self.job = beat.job
                self.job_first = True
                if entry.refused():
                    self.config += 1
                    self.state = "refused"
                else:
                    self.state = "data"
                    self.q = 0
                    self.values = []
                continue
            if self.state == "data":
                if beat.first and not self.job_first:
                    self.framing += 1
                    self.marker(1, 0)
                    self.state = "idle"
                    continue
                self.job_first = False
                need = self.entry.received_length(self.q)
                beats = (need + LANES - 1) // LANES
                taken = len(self.values) // LANES
                if beat.last and taken + 1 < beats:
                    self.framing += 1
                    self.marker(1, 0)
                    self.state = "idle"
                    return
                self.values += beat.values
                if taken + 1 < beats:
                    return
                received = self.values[:need]
                self.values = []
                s, _, _ = self.entry.counts(self.q)
                _, _, k = dims(self.entry.length, self.entry.rate)
                last_codeword = self.q == self.entry.codewords - 1
                llr = channel_llrs(self.entry, self.q, received)
                self.items.append(("C", self.job, self.entry, k - s,
                                   int(last_codeword and beat.last), rows_of(self.entry, llr)))
                self.q += 1
                if last_codeword:
                    if beat.last:
                        self.state = "idle"
                    else:
                        self.framing += 1
                        self.state = "drain"
                elif beat.last:
                    self.framing += 1
                    self.marker(1, 0)
                    self.state = "idle"
                return
            if self.state == "drain":
                if beat.first:
                    self.marker(1, 0)
                    self.state = "idle"
                    continue
                if beat.last:
                    self.marker(1, 0)
                    self.state = "idle"
                return
            if self.state == "refused":
                if beat.first and not self.job_first:
                    self.framing += 1
                    self.marker(1, 1)
                    self.state = "idle"
                    continue
                self.job_first = False
                if beat.last:
                    self.marker(0, 1)
                    self.state = "idle"
                return


def random_llr(rng):
    pick = rng.random()
    if pick < 0.15:
        return rng.choice((-128, -127, 127))
    if pick < 0.3:
        return rng.randint(-128, -100) if rng.random() < 0.5 else rng.randint(100, 127)
    return rng.randint(-128, 127)


def random_entry(rng, args):
    length = rng.choice(args.lengths)
    rate = rng.randrange(4)
    _, n, k = dims(length, rate)
    codewords = rng.choice((1, 1, 2, 2, 3, 4, 5))
    limit = rng.randint(1, 15)
    early = rng.randrange(2)
    shorten = puncture = repeat = (0, 0)
    if args.plain:
        return Entry(length, rate, limit, early, codewords, shorten, puncture, repeat)
    if rng.random() < 0.1:
        # Codewords of one or two beats
        shorten = (k - rng.randint(1, 20), rng.randint(0, codewords))
        puncture = (n - k - rng.randint(1, 20), rng.randint(0, codewords))
        return Entry(length, rate, limit, early, codewords, shorten, puncture, repeat)
    if rng.random() < 0.6:
        top = rng.choice((k - 2, k // 2, 40, 3))
        shorten = (rng.randint(0, top), rng.randint(0, codewords + 1))
    mode = rng.random()
    if mode < 0.35:
        top = rng.choice((n - k - 1, (n - k) // 2, 20))
        puncture = (rng.randint(0, top), rng.randint(0, codewords + 1))
    elif mode < 0.75:
        s_max = shorten[0] + (shorten[1] != 0)
        t_len = n - s_max
        top = rng.choice((5, 40, t_len, 3 * t_len + 7))
        repeat = (rng.randint(0, top), rng.randint(0, codewords + 1))
    return Entry(length, rate, limit, early, codewords, shorten, puncture, repeat)


def refused_entry(rng):
    entry = Entry(rng.randrange(3), rng.randrange(4), rng.randint(1, 15), 0, 2, (0, 0), (0, 0),
                  (0, 0))
    _, n, k = dims(entry.length, entry.rate)
    reason = rng.randrange(6)
    if reason == 0:
        entry.length = 3
    elif reason == 1:
        entry.codewords = 0
    elif reason == 2:
        entry.shorten = (k - 1, 1) if rng.random() < 0.5 else (k, 0)
    elif reason == 3:
        entry.puncture = (n - k, 1)
    elif reason == 4:
        entry.puncture = (1, 0)
        entry.repeat = (0, 3)
    else:
        entry.limit = 0
    return entry


def job_beats(rng, entry, job, gap):
    beats = []
    for q in range(entry.codewords):
        count = entry.received_length(q)
        values = [random_llr(rng) for _ in range(count)]
        for start in range(0, count, LANES):
            chunk = values[start:start + LANES]
            chunk = chunk + [rng.randint(-128, 127) for _ in range(LANES - len(chunk))]
            beats.append(Beat(chunk, False, False, job, gap()))
    beats[0].first = True
    beats[-1].last = True
    return beats


def garbage(rng, count, job, gap):
    return [Beat([rng.randint(-128, 127) for _ in range(LANES)], False, False, job, gap())
            for _ in range(count)]


def one_beat_entry(limit, codewords):
    """n = 1,296 rate 3/4, shortened and punctured to one beat of 32 LLRs a codeword."""
    _, n, k = dims(1, 2)
    return Entry(1, 2, limit, 1, codewords, (k - 16, 0), (n - k - 16, 0), (0, 0))


def queue_room(rng, reference, table, lines, emit):
    """Items fill the queue while every slot is busy, and a beat is offered with six waiting.

    Nine one-beat jobs, each offered as soon as the one before was taken: entry 1 takes one
    codeword, entry 2 two and entry 3 is refused. The beat of the ninth job must wait for tready
    until fewer than six items wait, and its codeword must then reach the queue within C_in."""
    entries = {1: one_beat_entry(1, 1), 2: one_beat_entry(1, 2), 3: one_beat_entry(0, 1)}
    for index, entry in entries.items():
        table[index] = entry
        lines.append(entry.line(index))
    # Every slot stays busy long after its claim, so the items wait in the queue
    lines.append("P 150")
    jobs = ((1, True), (1, False), (3, False), (3, True), (3, False), (2, True), (3, False),
            (3, True), (2, True))
    for job, last in jobs:
        beat = Beat([random_llr(rng) for _ in range(LANES)], True, last, job, 0)
        emit(beat, entries[job])
    lines.append("P 0")


def flush_count(rng, reference, table, lines, emit):
    """FLUSH at every offset from 0 to 6 cycles after a beat that reveals errors.

    Each case starts on an idle input with every count made, holds the dispatch so that nothing
    of the case is claimed, offers its beats, which are taken in consecutive cycles, and writes
    FLUSH with its access phase `offset` cycles after the last beat's handshake. The count of an
    error is due in cycle h + 4 (h + 5 for a second framing error of the beat), the framing counts
    go one a cycle in order, and a count is made when the access phase is in its cycle or later."""
    _, n, k = dims(2, 0)
    long_entry = Entry(2, 0, 1, 0, 1, (0, 0), (0, 0), (0, 0))
    two_words = Entry(2, 0, 1, 0, 2, (0, 0), (0, 0), (0, 0))
    refused = Entry(2, 0, 0, 0, 1, (0, 0), (0, 0), (0, 0))
    table[1], table[2], table[3] = long_entry, two_words, refused
    for index in (1, 2, 3):
        lines.append(table[index].line(index))

    def job(entry, index, gap):
        return job_beats(rng, entry, index, lambda: gap)

    cases = []
    # No tlast on the job's last beat
    beats = job(long_entry, 1, 0)
    beats[-1].last = False
    cases.append(("no_tlast", beats))
    # tlast at the end of the first of two codewords
    beats = job(two_words, 2, 0)
    cases.append(("codeword_tlast", beats[:(two_words.received_length(0) + LANES - 1) // LANES]))
    cases[-1][1][-1].last = True
    # A first flag inside a job, on a beat without tlast
    beats = job(long_entry, 1, 0)[:5] + job(long_entry, 1, 0)[:1]
    cases.append(("first_inside", beats))
    # A first flag inside a job, on a beat with tlast that leaves its codeword incomplete: two
    # framing errors
    beats = job(long_entry, 1, 0)[:5] + job(long_entry, 1, 0)[:1]
    beats[-1].last = True
    cases.append(("first_inside_tlast", beats))
    # A first flag inside a job whose own entry is refused: a framing and a configuration error
    beats = job(long_entry, 1, 0)[:5] + garbage(rng, 1, 3, lambda: 0)
    beats[-1].first = True
    cases.append(("first_inside_refused", beats))
    # A refused entry
    beats = garbage(rng, 1, 3, lambda: 0)
    beats[0].first = True
    beats[0].last = True
    cases.append(("refused", beats))
    # A beat outside a job, after a clean job
    beats = job(long_entry, 1, 0) + garbage(rng, 1, 1, lambda: 0)
    cases.append(("outside", beats))
    # A beat outside a job with tlast right after a beat with two framing errors: its count waits
    # a cycle behind the second of them
    beats = job(long_entry, 1, 0)[:5] + job(long_entry, 1, 0)[:1] + garbage(rng, 1, 1, lambda: 0)
    beats[-2].last = True
    beats[-1].last = True
    cases.append(("outside_behind_two", beats))

    for name, beats in cases:
        for offset in range(7):
            keep = len(reference.items)
            lines.append("H %d" % keep)
            # The case starts after every earlier count was made
            beats[0].gap = 20
            framing_cycles = []
            config_cycles = []
            made = 0
            for index, beat in enumerate(beats):
                framing, config = emit(beat, table[beat.job])
                for second in range(framing):
                    made = max(index + 4 + second, made + 1)
                    framing_cycles.append(made)
                config_cycles += [index + 4] * config
            lines.append("G %d" % offset)
            access = len(beats) - 1 + offset
            dropped_framing = sum(1 for cycle in framing_cycles if cycle > access)
            dropped_config = sum(1 for cycle in config_cycles if cycle > access)
            reference.flush(keep, dropped_framing, dropped_config)
            beats = [Beat(list(b.values), b.first, b.last, b.job, b.gap) for b in beats]
    # The input ends idle after each case, with every later job starting on a first flag
    lines.append("P 0")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=40)
    parser.add_argument("--errors", action="store_true", help="mix in framing and entry errors")
    parser.add_argument("--flush", action="store_true", help="mix in FLUSH requests inside jobs")
    parser.add_argument("--plain", action="store_true", help="no shortening, puncturing or repetition")
    parser.add_argument("--lengths", type=int, nargs="+", default=[0, 1, 2])
    parser.add_argument("--gap", default="random", help="'random' or a fixed idle count between beats")
    parser.add_argument("--directed", choices=("queue_room", "flush_count"),
                        help="a directed case instead of random jobs")
    parser.add_argument("--stimulus", required=True)
    parser.add_argument("--expected", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    def gap():
        if args.gap == "random":
            return rng.choice((0, 0, 0, 0, 1, 2, 5))
        return int(args.gap)

    def emit(beat, entry):
        """Adds the beat and returns the framing and configuration errors it reveals."""
        codewords = sum(item[0] == "C" for item in reference.items)
        items = len(reference.items)
        framing, config = reference.framing, reference.config
        reference.beat(beat, entry if beat.first else None)
        completes = sum(item[0] == "C" for item in reference.items) > codewords
        items = len(reference.items) - items
        framing, config = reference.framing - framing, reference.config - config
        word = 0
        for lane, value in enumerate(beat.values):
            word |= (value & 0xFF) << (8 * lane)
        lines.append("B %d %d %d %d %d %d %d %d %064x" % (
            beat.gap, int(beat.last), int(beat.first), beat.job, int(completes), items, framing,
            config, word))
        return framing, config

    reference = Reference()
    table = [Entry(0, 0, 8, 0, 0, (0, 0), (0, 0), (0, 0)) for _ in range(16)]
    lines = []
    if args.directed == "queue_room":
        queue_room(rng, reference, table, lines, emit)
    elif args.directed == "flush_count":
        flush_count(rng, reference, table, lines, emit)
    for _ in range(0 if args.directed else args.jobs):
        job = rng.randrange(16)
        kind = "normal"
        if args.errors:
            kind = rng.choice(("normal", "normal", "refused", "early_tlast", "codeword_tlast",
                               "no_tlast", "first_inside", "orphans"))
        entry = refused_entry(rng) if kind == "refused" else random_entry(rng, args)
        if kind == "codeword_tlast" and entry.codewords < 2:
            entry.codewords = 2
        table[job] = entry
        lines.append(entry.line(job))
        if args.flush and kind != "refused" and rng.random() < 0.3:
            # The dispatch is held, so what the buffer completes after the hold is dropped
            keep = len(reference.items)
            lines.append("H %d" % keep)
            beats = job_beats(rng, entry, job, gap)
            limit = 0
            for q in range(min(2, entry.codewords)):
                limit += (entry.received_length(q) + LANES - 1) // LANES
            cut = rng.randint(1, limit)
            for beat in beats[:cut]:
                emit(beat, entry)
            lines.append("F")
            reference.flush(keep)
            for beat in beats[cut:]:
                emit(beat, entry)
            continue
        if kind == "refused":
            beats = garbage(rng, rng.randint(1, 5), job, gap)
            beats[0].first = True
            beats[-1].last = rng.random() < 0.7
        else:
            beats = job_beats(rng, entry, job, gap)
        if kind == "early_tlast":
            cut = rng.randrange(len(beats))
            beats = beats[:cut + 1]
            beats[-1].last = True
        elif kind == "codeword_tlast":
            cut = (entry.received_length(0) + LANES - 1) // LANES
            beats = beats[:cut]
            beats[-1].last = True
        elif kind == "no_tlast":
            beats[-1].last = False
            extra = garbage(rng, rng.randint(0, 3), job, gap)
            if extra and rng.random() < 0.6:
                extra[-1].last = True
            beats += extra
        elif kind == "first_inside":
            cut = rng.randrange(len(beats))
            beats = beats[:cut + 1]
            beats[-1].last = False
        elif kind == "orphans":
            extra = garbage(rng, rng.randint(1, 4), job, gap)
            if rng.random() < 0.5:
                extra[rng.randrange(len(extra))].last = True
            beats = extra + beats
        for beat in beats:
            emit(beat, table[job])

    # A clean job closes whatever an error left open
    job = rng.randrange(16)
    entry = random_entry(rng, args)
    table[job] = entry
    lines.append(entry.line(job))
    for beat in job_beats(rng, entry, job, gap):
        emit(beat, entry)

    with open(args.stimulus, "w") as stimulus:
        stimulus.write("\n".join(lines) + "\nE\n")

    with open(args.expected, "w") as expected:
        for item in reference.items:
            if item[0] == "M":
                expected.write("M %d %d %d\n" % item[1:])
            else:
                _, job, entry, info_bits, end_of_job, rows = item
                expected.write("C %d %d %d %d %d %d %d\n" % (
                    job, entry.length, entry.rate, info_bits, end_of_job, entry.limit, entry.early))
                for row in rows:
                    expected.write("R %s\n" % row)
        expected.write("N %d %d %d\n" % (len(reference.items), reference.framing, reference.config))


if __name__ == "__main__":
    main()

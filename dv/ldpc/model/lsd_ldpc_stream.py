"""Transaction-level model of the LDPC decoder's streams, job builder and expected-file writer."""

import json
import math
import pathlib
from dataclasses import dataclass, field

import numpy as np

import lsd_ldpc_encoder as encoder
import lsd_ldpc_float as reference
import lsd_ldpc_model as model
from lsd_ldpc_codes import CODES

IN_LANES = 32
OUT_BITS = 128
NUM_JOBS = 16
LENGTH_RESERVED = 3

# Output tuser fields
USER_VALID_SHIFT = 4
USER_CRITERION = 1 << 12
USER_ITERATIONS_SHIFT = 13
USER_END_OF_JOB = 1 << 17
USER_FRAMING_ERROR = 1 << 19
USER_CONFIG_ERROR = 1 << 20

# Input tuser
USER_FIRST = 1 << 4

# Register map
REG_JOB_BASE = 0x100
REG_JOB_STRIDE = 0x20
IRQ_JOB_END = 1
IRQ_CRITERION_FAIL = 2
IRQ_FRAMING = 4
IRQ_CONFIG = 8

ENTRY_FIELDS = ("length", "rate", "limit", "early_stop", "codewords", "shorten_base", "shorten_extra",
                "puncture_base", "puncture_extra", "repeat_base", "repeat_extra")


# Reset release. Cycles count from the release of rst_n: cycle 0 is the first cycle whose closing
# clock edge samples it high, and IN_RESET stands for a cycle while it is low.
IN_RESET = -1
FIRST_ACCEPT_CYCLE = 1

# Where the first input beat and the APB access phase of a segment that starts at reset begin,
# for each way the testbench offers them
RESET_OFFERS = {"cycle1": {"beat": 1, "access": 2},
                "cycle0": {"beat": 0, "access": 1},
                "in_reset": {"beat": IN_RESET, "access": IN_RESET},
                "held": {"beat": IN_RESET, "access": IN_RESET}}

# An access whose setup phase fell in reset completes with pslverr and changes nothing
# (interface document, Reset). With "held" the beat and the setup phase are offered in the cycle
# that the edge asserting rst_n closes, and both are held across the reset. The reset clears what
# that edge decoded, so we expect the access to end as one whose setup phase fell in reset.
ERROR_AFTER_RESET_SETUP = True


def after_reset(offer):
    """Handshakes of the first beat and of an APB write offered at reset, with the job buffer empty.

    Neither is taken before FIRST_ACCEPT_CYCLE, so a beat or an access phase that starts in reset
    or in cycle 0 waits for it, and one that starts later is taken when it is offered.
    """
    timing = RESET_OFFERS[offer]
    setup_in_reset = timing["access"] <= 0
    return {"beat_taken": max(timing["beat"], FIRST_ACCEPT_CYCLE),
            "access_done": max(timing["access"], FIRST_ACCEPT_CYCLE),
            "access_error": setup_in_reset and ERROR_AFTER_RESET_SETUP}


def reset_entry():
    entry = dict.fromkeys(ENTRY_FIELDS, 0)
    entry["limit"] = 8
    return entry


def make_entry(**fields):
    entry = reset_entry()
    unknown = set(fields) - set(entry)
    if unknown:
        raise ValueError(f"unknown job table fields {sorted(unknown)}")
    entry.update(fields)
    return entry


# Cycle of an error's count from the handshake of the beat that reveals it, and of a second
# framing count on the same beat (interface document, Errors)
COUNT_CYCLE = {"refused": 4, "early_tlast": 4, "missing_tlast": 4, "first_inside": 4,
               "outside_job": 4}
SECOND_COUNT_CYCLE = 5

# A job whose entry has at least this much shortening and puncturing below k and n - k can have
# codewords of three beats or fewer, and its beats are taken one at a time (interface document,
# Input stream)
SHORT_JOB_MARGIN = 97


def code_of(entry):
    return 4 * entry["length"] + entry["rate"]


def refused(entry):
    """True when the decoder refuses the entry."""
    entry = make_entry(**entry)
    if entry["length"] == LENGTH_RESERVED or entry["codewords"] == 0 or entry["limit"] == 0:
        return True
    code = CODES[code_of(entry)]
    shorten = entry["shorten_base"] + (entry["shorten_extra"] != 0)
    puncture = entry["puncture_base"] + (entry["puncture_extra"] != 0)
    repeat = entry["repeat_base"] + (entry["repeat_extra"] != 0)
    return shorten >= code["k"] or puncture > code["n"] - code["k"] or (puncture > 0 and repeat > 0)


def short_job(entry):
    """True when the input holds its beats one at a time in a job of this entry."""
    entry = make_entry(**entry)
    if entry["length"] == LENGTH_RESERVED:
        return False
    code = CODES[code_of(entry)]
    shorten = entry["shorten_base"] + (entry["shorten_extra"] != 0)
    puncture = entry["puncture_base"] + (entry["puncture_extra"] != 0)
    return (shorten >= code["k"] - SHORT_JOB_MARGIN
            and puncture >= code["n"] - code["k"] - SHORT_JOB_MARGIN)


@dataclass
class ErrorCount:
    """One count of COUNT_FRAMING or COUNT_CONFIG, made cycles after the handshake of beat."""
    counter: str
    kind: str
    beat: int
    cycles: int


@dataclass
class BeatFraming:
    """What the framing makes of one beat: whether it belongs to a job of a short entry, and
    whether that job is still open after it."""
    short_job: bool
    open_after: bool


@dataclass
class Counts:
    shorten: int
    puncture: int
    repeat: int
    sent: int
    llrs: int
    beats: int
    info_bits: int


def codeword_counts(entry, index):
    entry = make_entry(**entry)
    code = CODES[code_of(entry)]
    shorten = encoder.codeword_counts(entry["shorten_base"], entry["shorten_extra"], index)
    puncture = encoder.codeword_counts(entry["puncture_base"], entry["puncture_extra"], index)
    repeat = encoder.codeword_counts(entry["repeat_base"], entry["repeat_extra"], index)
    sent = code["n"] - shorten - puncture
    return Counts(shorten=shorten, puncture=puncture, repeat=repeat, sent=sent, llrs=sent + repeat,
                  beats=math.ceil((sent + repeat) / IN_LANES), info_bits=code["k"] - shorten)


@dataclass
class Beat:
    lanes: np.ndarray
    job: int = 0
    first: bool = False
    last: bool = False

    def data(self):
        value = 0
        for lane, llr in enumerate(self.lanes):
            value |= (int(llr) & 0xFF) << (8 * lane)
        return value

    def user(self):
        return (self.job & 0xF) | (USER_FIRST if self.first else 0)


@dataclass
class OutBeat:
    data: int
    user: int
    last: bool


@dataclass
class Item:
    kind: str
    job: int
    end_of_job: bool = False
    framing_error: bool = False
    config_error: bool = False
    index: int = 0
    code: int = 0
    limit: int = 0
    early_stop: bool = False
    counts: Counts = None
    llrs: np.ndarray = None
    result: model.DecodeResult = None
    last_input_beat: int = -1

    @property
    def marker(self):
        return self.kind == "marker"

    @property
    def info_bits(self):
        return self.result.bits[:self.counts.info_bits]

    def beats(self):
        if self.marker:
            user = (self.job | USER_END_OF_JOB | (USER_FRAMING_ERROR if self.framing_error else 0)
                    | (USER_CONFIG_ERROR if self.config_error else 0))
            return [OutBeat(data=0, user=user, last=True)]
        bits = self.info_bits
        count = math.ceil(len(bits) / OUT_BITS)
        beats = []
        for number in range(count):
            chunk = bits[number * OUT_BITS:(number + 1) * OUT_BITS]
            data = int("".join("1" if bit else "0" for bit in chunk[::-1]), 2)
            user = self.job | len(chunk) << USER_VALID_SHIFT
            last = number == count - 1
            if last:
                user |= (USER_CRITERION if self.result.criterion else 0)
                user |= self.result.iterations << USER_ITERATIONS_SHIFT
                user |= USER_END_OF_JOB if self.end_of_job else 0
            beats.append(OutBeat(data=data, user=user, last=last))
        return beats


class Decoder:
    """The decoder as seen at its streams. Feed beats with run(), read items and counters."""

    IDLE, OPEN, REFUSED, DROPPING = range(4)

    def __init__(self, table=None):
        self.table = {job: reset_entry() for job in range(NUM_JOBS)}
        for job, entry in (table or {}).items():
            self.write_entry(job, entry)
        self.counters = {"codewords": 0, "criterion_fail": 0, "framing": 0, "config": 0}
        self.irq_status = 0
        self.error_counts = []
        self.beat_framing = []
        self.state = self.IDLE
        self.stray = False
        self.beat_index = -1
        self.entry = None
        self.job = 0
        self.index = 0
        self.lanes = []

    def write_entry(self, job, entry):
        self.table[job] = make_entry(**entry)

    def run(self, beats):
        """Takes beats in order and returns the items they complete, decoded, in output order."""
        items = []
        for beat in beats:
            self.beat_index += 1
            in_job = beat.first or self.state != self.IDLE
            items += self._take(beat)
            self.beat_framing.append(BeatFraming(short_job=in_job and short_job(self.entry),
                                                 open_after=self.state != self.IDLE))
        self._decode(items)
        for item in items:
            if item.end_of_job:
                self.irq_status |= IRQ_JOB_END
            if not item.marker:
                self.counters["codewords"] += 1
                if not item.result.criterion:
                    self.counters["criterion_fail"] += 1
                    self.irq_status |= IRQ_CRITERION_FAIL
        return items

    # Framing

    def _count(self, counter, kind):
        """Records the count of an error revealed by the current beat. A second framing count
        on the same beat comes a cycle later."""
        earlier = [error for error in self.error_counts
                   if error.beat == self.beat_index and error.counter == counter]
        cycles = SECOND_COUNT_CYCLE if earlier else COUNT_CYCLE[kind]
        self.error_counts.append(ErrorCount(counter, kind, self.beat_index, cycles))

    def _marker(self, framing=False, config=False):
        if framing:
            self.counters["framing"] += 1
            self.irq_status |= IRQ_FRAMING
        if config:
            self.counters["config"] += 1
            self.irq_status |= IRQ_CONFIG
        self.state = self.IDLE
        return Item(kind="marker", job=self.job, end_of_job=True, framing_error=framing, config_error=config,
                    last_input_beat=self.beat_index)

    def _take(self, beat):
        items = []
        if beat.first:
            # A first flag ends whatever is open with a framing error, a refused job with both errors
            # The drop after a missing tlast was counted when it began
            if self.state == self.OPEN:
                self._count("framing", "first_inside")
                items.append(self._marker(framing=True))
            elif self.state == self.DROPPING:
                items.append(self._marker(framing=True))
            elif self.state == self.REFUSED:
                self._count("framing", "first_inside")
                items.append(self._marker(framing=True, config=True))
            self.stray = False
            self.job = beat.job
            self.entry = dict(self.table[beat.job])
            self.index = 0
            self.lanes = []
            if refused(self.entry):
                self._count("config", "refused")
                self.state = self.REFUSED
                if beat.last:
                    items.append(self._marker(config=True))
                return items
            self.state = self.OPEN
            return items + self._codeword_beat(beat)

        if self.state == self.IDLE:
            # One count per run of beats outside a job, and tlast ends the run
            if not self.stray:
                self._count("framing", "outside_job")
                self.counters["framing"] += 1
                self.irq_status |= IRQ_FRAMING
            self.stray = not beat.last
        elif self.state == self.REFUSED:
            if beat.last:
                items.append(self._marker(config=True))
        elif self.state == self.DROPPING:
            if beat.last:
                items.append(self._marker(framing=True))
        else:
            items += self._codeword_beat(beat)
        return items

    def _codeword_beat(self, beat):
        items = []
        counts = codeword_counts(self.entry, self.index)
        self.lanes.append(np.asarray(beat.lanes, dtype=np.int32))
        complete = len(self.lanes) == counts.beats
        last_codeword = self.index == self.entry["codewords"] - 1
        if complete:
            llrs = np.concatenate(self.lanes)[:counts.llrs]
            items.append(Item(kind="codeword", job=self.job, end_of_job=beat.last and last_codeword,
                              index=self.index, code=code_of(self.entry), limit=self.entry["limit"],
                              early_stop=bool(self.entry["early_stop"]), counts=counts,
                              llrs=model.channel_llrs(code_of(self.entry), llrs, counts.shorten,
                                                      counts.puncture, counts.repeat),
                              last_input_beat=self.beat_index))
            self.lanes = []
            self.index += 1

        if beat.last:
            if complete and last_codeword:
                self.state = self.IDLE
            else:
                self._count("framing", "early_tlast")
                items.append(self._marker(framing=True))
        elif complete and last_codeword:
            self._count("framing", "missing_tlast")
            self.state = self.DROPPING
        return items

    # Decoding, batched over codewords of the same settings

    @staticmethod
    def _decode(items):
        groups = {}
        for item in items:
            if not item.marker:
                groups.setdefault((item.code, item.limit, item.early_stop), []).append(item)
        for (code, limit, early_stop), members in groups.items():
            results = model.decode_batch(code, np.array([item.llrs for item in members]), limit, early_stop)
            for number, item in enumerate(members):
                item.result = results[number]


# Stimulus

@dataclass
class Job:
    job: int
    entry: dict
    beats: list = field(default_factory=list)
    info: list = field(default_factory=list)
    sent: list = field(default_factory=list)
    received: list = field(default_factory=list)


def make_job(job, entry, info=None, seed=0, ebn0_db=None, llrs=None, alpha=reference.ALPHA):
    """Builds the beats of one job.

    The information bits of each codeword come from info or from the seed. The LLRs are either
    BPSK over AWGN at ebn0_db (per information bit, counting repetition) or given whole in llrs,
    one array of T + r values per codeword.
    """
    entry = make_entry(**entry)
    if refused(entry):
        raise ValueError("make_job needs an entry the decoder accepts")
    if (ebn0_db is None) == (llrs is None):
        raise ValueError("give exactly one of ebn0_db and llrs")
    rng = np.random.default_rng(seed)
    code = code_of(entry)
    result = Job(job=job, entry=entry)

    for index in range(entry["codewords"]):
        counts = codeword_counts(entry, index)
        if info is not None:
            bits = np.asarray(info[index], dtype=np.uint8)
        else:
            bits = rng.integers(0, 2, counts.info_bits).astype(np.uint8)
        sent = encoder.transmit(code, bits, counts.shorten, counts.puncture, counts.repeat)
        if llrs is not None:
            received = np.asarray(llrs[index], dtype=np.int32)
            if len(received) != counts.llrs:
                raise ValueError(f"codeword {index} needs {counts.llrs} LLRs, got {len(received)}")
        else:
            samples, sigma = reference.bpsk_awgn(rng, sent, ebn0_db, counts.info_bits / counts.llrs)
            received = reference.quantize(reference.float_llrs(samples, sigma), alpha)
        result.info.append(bits)
        result.sent.append(sent)
        result.received.append(received)

        # Every codeword starts on a new beat, unused lanes zero
        padded = np.zeros(counts.beats * IN_LANES, dtype=np.int32)
        padded[:counts.llrs] = received
        for number in range(counts.beats):
            result.beats.append(Beat(lanes=padded[number * IN_LANES:(number + 1) * IN_LANES], job=job))

    result.beats[0].first = True
    result.beats[-1].last = True
    return result


def stray_beats(count, job=0, seed=0):
    rng = np.random.default_rng(seed)
    return [Beat(lanes=rng.integers(-128, 128, IN_LANES), job=job) for _ in range(count)]


# Expected files

def entry_writes(job, entry):
    """APB writes, as (offset, value), that load one job table entry."""
    base = REG_JOB_BASE + REG_JOB_STRIDE * job
    config = (entry["length"] | entry["rate"] << 2 | entry["limit"] << 4
              | (1 << 8 if entry["early_stop"] else 0))
    return [(base, config),
            (base + 0x4, entry["codewords"]),
            (base + 0x8, entry["shorten_base"] | entry["shorten_extra"] << 16),
            (base + 0xC, entry["puncture_base"] | entry["puncture_extra"] << 16),
            (base + 0x10, entry["repeat_base"] | entry["repeat_extra"] << 16)]


def write_case(folder, entries, beats, items, counters, irq_status=None):
    """Writes the job table, input beats, expected output beats and meta.json of one case."""
    folder = pathlib.Path(folder)
    folder.mkdir(parents=True, exist_ok=True)

    with open(folder / "jobs.txt", "w") as out:
        for job, entry in sorted(entries.items()):
            for offset, value in entry_writes(job, make_entry(**entry)):
                out.write(f"{offset:03x} {value:08x}\n")

    with open(folder / "input.txt", "w") as out:
        for beat in beats:
            out.write(f"{beat.data():064x} {beat.user():02x} {int(beat.last)}\n")

    described = []
    output_beats = 0
    with open(folder / "expected.txt", "w") as out:
        for number, item in enumerate(items):
            item_beats = item.beats()
            for beat in item_beats:
                out.write(f"{beat.data:032x} {beat.user:06x} {int(beat.last)}\n")
            entry = {"item": number, "kind": item.kind, "job": item.job, "first_output_beat": output_beats,
                     "output_beats": len(item_beats), "last_input_beat": item.last_input_beat}
            if item.marker:
                entry.update(framing_error=item.framing_error, config_error=item.config_error)
            else:
                entry.update(index=item.index, code=item.code, limit=item.limit, early_stop=item.early_stop,
                             info_bits=item.counts.info_bits, criterion=bool(item.result.criterion),
                             iterations=item.result.iterations, end_of_job=item.end_of_job)
            described.append(entry)
            output_beats += len(item_beats)

    meta = {
        "input_beats": len(beats),
        "output_beats": output_beats,
        "items": len(items),
        "codewords": sum(not item.marker for item in items),
        "markers": sum(item.marker for item in items),
        "counters": dict(counters),
        "item_list": described,
    }
    if irq_status is not None:
        meta["irq_status"] = irq_status
    with open(folder / "meta.json", "w") as out:
        json.dump(meta, out, indent=1)
        out.write("\n")
    return meta


def build_case(folder, jobs, extra_entries=None, beats=None):
    """Runs the model on jobs (or on given beats) and writes the case. Returns the decoder."""
    entries = {job.job: job.entry for job in jobs}
    entries.update(extra_entries or {})
    if beats is None:
        beats = [beat for job in jobs for beat in job.beats]
    decoder = Decoder(entries)
    items = decoder.run(beats)
    if decoder.state in (decoder.REFUSED, decoder.DROPPING):
        raise ValueError("the beats end while a job's beats are dropped, before its marker and counts")
    write_case(folder, entries, beats, items, decoder.counters, decoder.irq_status)
    return decoder, items

#!/usr/bin/env python3
"""Self-checks of the LDPC decoder's bit-true, floating-point and stream models."""

import dataclasses
import json
import pathlib
import sys
import tempfile
import time
import traceback

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
import lsd_ldpc_encoder as encoder  # noqa: E402
import lsd_ldpc_float as reference  # noqa: E402
import lsd_ldpc_model as model  # noqa: E402
import lsd_ldpc_stream as stream  # noqa: E402
from lsd_ldpc_codes import CODES  # noqa: E402

CHECKS = {}


def check(function):
    CHECKS[function.__name__] = function
    return function


def expect(condition, message):
    if not condition:
        raise AssertionError(message)


# Helpers

def parity_rows(code_number):
    """Bits of every parity check, straight from the base matrix, one array per block row."""
    code = CODES[code_number]
    z = code["z"]
    rows = np.arange(z)[:, None]
    return [z * np.array([column for column, shift in enumerate(shifts) if shift >= 0])
            + (rows + np.array([shift for shift in shifts if shift >= 0])) % z
            for shifts in code["base"]]


def syndrome_zero(code_number, bits):
    return all(not (np.asarray(bits)[row].sum(axis=1) % 2).any() for row in parity_rows(code_number))


def noisy_words(rng, code_number, count, ebn0_db):
    code = CODES[code_number]
    words = np.array([encoder.encode(code_number, rng.integers(0, 2, code["k"])) for _ in range(count)])
    received, sigma = reference.bpsk_awgn(rng, words, ebn0_db, code["k"] / code["n"])
    return words, reference.quantize(reference.float_llrs(received, sigma))


def same_result(first, second):
    return (np.array_equal(first.bits, second.bits) and first.criterion == second.criterion
            and first.iterations == second.iterations and list(first.criteria) == list(second.criteria)
            and np.array_equal(first.app, second.app))


def describe(result):
    return f"criterion {result.criterion}, iterations {result.iterations}, criteria {result.criteria}"


# Bit-true model

@check
def high_snr():
    rng = np.random.default_rng(100)
    for number, code in enumerate(CODES):
        words, llrs = noisy_words(rng, number, 4, 7.0)
        results = model.decode_batch(number, llrs, 8, True)
        for index, word in enumerate(words):
            expect(np.array_equal(results.bits[index], word), f"{code['name']} word {index} not decoded")
            expect(results.criterion[index], f"{code['name']} word {index} criterion failed")
            expect(syndrome_zero(number, results.bits[index]), f"{code['name']} syndrome")
        single = model.decode(number, llrs[0], 8, True)
        expect(np.array_equal(single.bits, words[0]) and single.criterion,
               f"{code['name']} single decode {describe(single)}")


@check
def batch_equals_single():
    rng = np.random.default_rng(101)
    for number, code in enumerate(CODES):
        for ebn0_db in (0.5, 2.5):
            _, llrs = noisy_words(rng, number, 2, ebn0_db + 0.3 * (number % 4))
            limit = int(rng.integers(1, 16))
            early_stop = bool(rng.integers(0, 2))
            batch = model.decode_batch(number, llrs, limit, early_stop)
            for index in range(len(llrs)):
                single = model.decode(number, llrs[index], limit, early_stop)
                expect(same_result(single, batch[index]),
                       f"{code['name']} Eb/N0 {ebn0_db} limit {limit} early stop {early_stop} "
                       f"word {index}: single {describe(single)}, batch {describe(batch[index])}")


@check
def saturation_corners():
    for number, code in enumerate(CODES):
        n = code["n"]
        name = code["name"]

        # All zero: every Q and message is zero, so nothing moves and zero decides 0
        zero = model.decode(number, np.zeros(n, dtype=int), 15, True)
        expect(zero.iterations == 1 and zero.criterion and not zero.bits.any() and not zero.app.any(),
               f"{name} all zero: {describe(zero)}")

        # All +127 is the all-zero codeword: messages only add confidence
        plus = model.decode_batch(number, np.full((1, n), 127), 15, False)[0]
        expect(all(plus.criteria) and not plus.bits.any(), f"{name} all +127: {describe(plus)}")
        expect(plus.app.min() >= 127 and plus.app.max() <= model.APP_MAX, f"{name} all +127 APP range")
        expect(model.decode(number, np.full(n, 127), 15, True).iterations == 1, f"{name} all +127 stop")

        # -128 reads as -127
        low = model.decode_batch(number, np.full((1, n), -128), 3, False)[0]
        minus = model.decode_batch(number, np.full((1, n), -127), 3, False)[0]
        expect(same_result(low, minus), f"{name} -128 differs from -127")

        # All -127 is a codeword only when every row has even weight, and then mirrors all +127
        even = all(len(layer) % 2 == 0 for layer in code["layers"])
        minus = model.decode_batch(number, np.full((1, n), -127), 15, False)[0]
        if even:
            expect(np.array_equal(minus.app, -plus.app) and all(minus.criteria),
                   f"{name} all -127 does not mirror all +127")
        else:
            expect(not minus.criteria[0], f"{name} all -127 met the criterion in iteration 1")
        expect(np.abs(minus.app).max() <= model.APP_MAX, f"{name} all -127 APP range")
        if minus.criterion:
            expect(syndrome_zero(number, minus.bits), f"{name} all -127 criterion without a codeword")


@check
def circulant_order():
    rng = np.random.default_rng(102)
    for number, code in enumerate(CODES):
        # Tiny LLRs, so equal magnitudes are everywhere
        llrs = rng.integers(-2, 3, (6, code["n"]))
        first_layer = model.table(number).bits[0]
        magnitudes = np.sort(np.abs(llrs[0][first_layer]), axis=0)
        expect(np.any(magnitudes[0] == magnitudes[1]), f"{code['name']} no tie in the stimulus")

        base = model.decode_batch(number, llrs, 6, True)
        for attempt in range(3):
            layers = [list(layer) for layer in code["layers"]]
            for layer in layers:
                rng.shuffle(layer)
            shuffled = model.with_layers(number, layers)
            other = model.decode_batch(shuffled, llrs, 6, True)
            for index in range(len(llrs)):
                expect(same_result(base[index], other[index]),
                       f"{code['name']} order {attempt} word {index}: {describe(base[index])} against "
                       f"{describe(other[index])}")
            single = model.decode(shuffled, llrs[0], 6, True)
            expect(same_result(base[0], single), f"{code['name']} order {attempt}, single decode")


@check
def early_termination():
    rng = np.random.default_rng(103)
    held = 0
    for number, code in enumerate(CODES):
        for ebn0_db in (1.5, 2.5, 3.5):
            _, llrs = noisy_words(rng, number, 16, ebn0_db)
            on = model.decode_batch(number, llrs, 12, True)
            off = model.decode_batch(number, llrs, 12, False)
            expect(np.all(off.iterations == 12), f"{code['name']} early stop off ran short")
            for index in range(len(llrs)):
                result = on[index]
                expect(result.criterion == (result.iterations < 12 or result.criteria[-1]),
                       f"{code['name']} stop rule {describe(result)}")
                expect(not any(result.criteria[:-1]), f"{code['name']} ran past the criterion")
                expect(list(off.criteria[index, :result.iterations]) == result.criteria,
                       f"{code['name']} criteria differ before the stop")
                if result.criterion:
                    held += 1
                    expect(syndrome_zero(number, result.bits), f"{code['name']} criterion without a codeword")
                    expect(np.array_equal(result.bits, off.bits[index]),
                           f"{code['name']} Eb/N0 {ebn0_db} word {index}: bits change after the criterion")
    expect(held > 250, f"only {held} codewords met the criterion")


@check
def channel_llrs():
    rng = np.random.default_rng(104)

    # Scalar reference of the rules, one LLR at a time
    def build(number, received, shorten, puncture, repeat):
        n, k = CODES[number]["n"], CODES[number]["k"]
        sent = n - shorten - puncture
        position = [t if t < k - shorten else t + shorten for t in range(sent)]
        llr = [0] * n
        for bit in range(k - shorten, k):
            llr[bit] = 127
        for t in range(sent):
            llr[position[t]] = max(int(received[t]), -127)
        for u in range(repeat):
            target = position[u % sent]
            llr[target] = min(127, max(-127, llr[target] + max(int(received[sent + u]), -127)))
        return np.array(llr)

    cases = [(0, 10, 5, 1500), (0, 0, 0, 0), (3, 0, 100, 0), (4, 647, 0, 2000), (8, 100, 0, 200),
             (11, 0, 324, 0), (7, 50, 0, 30000)]
    for number, shorten, puncture, repeat in cases:
        n = CODES[number]["n"]
        received = rng.integers(-128, 128, n - shorten - puncture + repeat)
        got = model.channel_llrs(number, received, shorten, puncture, repeat)
        want = build(number, received, shorten, puncture, repeat)
        expect(np.array_equal(got, want),
               f"code {number} shorten {shorten} puncture {puncture} repeat {repeat}: first difference "
               f"at bit {int(np.argmax(got != want))}")

    # 1,944 bits at rate 1/2, 100 shortened and 200 repeated
    received = rng.integers(-127, 128, 1844 + 200)
    llr = model.channel_llrs(8, received, 100, 0, 200)
    expect(np.all(llr[872:972] == 127), "shortened bits")
    expect(llr[0] == np.clip(received[0] + received[1844], -127, 127), "first repeated bit")
    expect(llr[199] == np.clip(received[199] + received[2043], -127, 127), "last repeated bit")
    expect(llr[200] == received[200] and llr[972] == received[872], "bits without repetition")

    # One information bit left, 700 repeated LLRs wrap twice over the 325 sent
    received = np.zeros(325 + 700, dtype=int)
    received[0] = 100
    received[1] = -5
    received[325:975] = 20
    received[975:] = -128
    llr = model.channel_llrs(0, received, 323, 0, 700)
    expect(llr[0] == 0, f"bit 0 is {llr[0]}, sequence 100 + 20 + 20 saturates to 127, then -127 gives 0")
    expect(llr[324] == -92, f"bit 324 is {llr[324]}, expected -5 + 20 + 20 - 127")
    expect(llr[372] == -87, f"bit 372 is {llr[372]}, expected 20 + 20 - 127")
    expect(llr[373] == 40, f"bit 373 is {llr[373]}, expected 20 + 20")
    expect(np.all(llr[1:324] == 127), "shortened bits")

    # Everything punctured that can be
    received = rng.integers(-127, 128, 540)
    llr = model.channel_llrs(3, received, 0, 108, 0)
    expect(np.array_equal(llr[:540], received) and not llr[540:].any(), "fully punctured parity")


# Stream model

# 648 bits at rate 1/2, 296 shortened bits in codeword 0 (352 LLRs, 11 beats) and 295 in the
# others (353 LLRs, 12 beats)
SMALL = {"length": 0, "rate": 0, "limit": 6, "early_stop": 1, "codewords": 3, "shorten_base": 295,
         "shorten_extra": 1}


def summary(items):
    return [(item.kind, item.job, item.index if not item.marker else None, item.end_of_job,
             item.framing_error, item.config_error) for item in items]


def codeword(job, index, end_of_job=False):
    return ("codeword", job, index, end_of_job, False, False)


def marker(job, framing=False, config=False):
    return ("marker", job, None, True, framing, config)


def counters(codewords=0, criterion_fail=0, framing=0, config=0):
    return {"codewords": codewords, "criterion_fail": criterion_fail, "framing": framing, "config": config}


def run_stream(entries, beats):
    decoder = stream.Decoder(entries)
    items = decoder.run(beats)
    return decoder, items


def small_job(job, seed, **changes):
    return stream.make_job(job, dict(SMALL, **changes), seed=seed, ebn0_db=8.0)


@check
def stream_normal():
    job = small_job(2, 200)
    expect([len(beats) for beats in (job.beats[:11], job.beats[11:23], job.beats[23:])] == [11, 12, 12]
           and len(job.beats) == 35, f"{len(job.beats)} beats")
    expect(job.beats[0].first and not any(beat.first for beat in job.beats[1:]), "first flag")
    expect(job.beats[-1].last and not any(beat.last for beat in job.beats[:-1]), "tlast")
    expect(not job.beats[22].lanes[1:].any(), "ignored lanes of codeword 1 are not zero")
    decoder, items = run_stream({2: job.entry}, job.beats)
    expect(summary(items) == [codeword(2, 0), codeword(2, 1), codeword(2, 2, True)], summary(items))
    expect(decoder.counters == counters(codewords=3), decoder.counters)
    expect(decoder.irq_status == stream.IRQ_JOB_END, decoder.irq_status)

    # Decoded bits, status and tuser of every beat
    for item, bits in zip(items, job.info):
        expect(np.array_equal(item.info_bits, bits), f"codeword {item.index} bits")
        beats = item.beats()
        expect(len(beats) == 1 and beats[0].last, "one output beat")
        valid = 28 if item.index == 0 else 29
        user = 2 | valid << 4 | 1 << 12 | item.result.iterations << 13 | (1 << 17 if item.index == 2 else 0)
        expect(beats[0].user == user, f"tuser {beats[0].user:06x}, expected {user:06x}")
        expect(beats[0].data == sum(int(bit) << v for v, bit in enumerate(bits)), "tdata")

    # Longer codewords: 1,944 bits at rate 5/6, 1,620 information bits in 13 beats
    entry = {"length": 2, "rate": 3, "limit": 8, "early_stop": 0, "codewords": 1}
    job = stream.make_job(0, entry, seed=201, ebn0_db=9.0)
    expect(len(job.beats) == 61, f"{len(job.beats)} input beats")
    _, items = run_stream({0: job.entry}, job.beats)
    beats = items[0].beats()
    expect([beat.user >> 4 & 0xFF for beat in beats] == [128] * 12 + [84], "valid bits")
    expect([beat.last for beat in beats] == [False] * 12 + [True], "output tlast")
    expect(all(beat.user >> 12 == 0 for beat in beats[:-1]), "status before the last beat")
    expect(beats[-1].user >> 12 == 1 | 8 << 1 | 1 << 5, f"status {beats[-1].user >> 12:x}")
    expect(np.array_equal(items[0].info_bits, job.info[0]), "bits")

    # Repetition wrapping once and puncturing, against the encoder's own words
    for changes in ({"repeat_base": 400, "repeat_extra": 2}, {"puncture_base": 60, "puncture_extra": 1}):
        job = small_job(5, 202, **changes)
        _, items = run_stream({5: job.entry}, job.beats)
        for item, bits, sent in zip(items, job.info, job.sent):
            expect(len(sent) == item.counts.llrs, f"{changes} LLR count")
            expect(np.array_equal(item.info_bits, bits), f"{changes} codeword {item.index}")


@check
def stream_refused():
    k, n = 324, 648
    cases = {
        "reserved length": {"length": 3},
        "no codewords": {"codewords": 0},
        "no information bit": {"shorten_base": k - 1, "shorten_extra": 1},
        "all shortened": {"shorten_base": k, "shorten_extra": 0},
        "too much puncturing": {"puncture_base": n - k, "puncture_extra": 1},
        "puncturing with repetition": {"puncture_base": 1, "repeat_extra": 1},
        "limit zero": {"limit": 0},
    }
    for name, changes in cases.items():
        entry = dict(SMALL, **changes)
        beats = stray_job(3, 4)
        decoder, items = run_stream({3: entry}, beats)
        expect(summary(items) == [marker(3, config=True)], f"{name}: {summary(items)}")
        expect(items[0].beats()[0].user == 0x120003 and items[0].beats()[0].data == 0, f"{name}: marker")
        expect(decoder.counters == counters(config=1), f"{name}: {decoder.counters}")
        expect(decoder.irq_status == stream.IRQ_JOB_END | stream.IRQ_CONFIG, f"{name}: irq")

    # The limits themselves are accepted
    for changes in ({"shorten_base": k - 1, "shorten_extra": 0}, {"shorten_base": k - 2}, {"puncture_base": n - k - 1, "puncture_extra": 1},
                    {"repeat_base": 5, "repeat_extra": 1}, {"limit": 15}):
        expect(not stream.refused(dict(SMALL, **changes)), f"{changes} refused")

    # A refused job without tlast ends at the next first flag, with both errors
    good = small_job(1, 210)
    beats = stray_job(3, 5, last=False) + good.beats
    decoder, items = run_stream({3: dict(SMALL, limit=0), 1: good.entry}, beats)
    expect(summary(items) == [marker(3, framing=True, config=True), codeword(1, 0), codeword(1, 1),
                              codeword(1, 2, True)], summary(items))
    expect(items[0].beats()[0].user == 0x1A0003 and items[0].beats()[0].data == 0,
           f"marker tuser {items[0].beats()[0].user:06x}")
    expect(items[0].last_input_beat == 5, f"marker after beat {items[0].last_input_beat}")
    expect(decoder.counters == counters(codewords=3, framing=1, config=1), decoder.counters)
    expect(decoder.irq_status == stream.IRQ_JOB_END | stream.IRQ_FRAMING | stream.IRQ_CONFIG,
           decoder.irq_status)

    # Ended by the first flag of another refused job, which ends on its own tlast
    beats = stray_job(3, 4, last=False) + stray_job(0, 2)
    decoder, items = run_stream({3: dict(SMALL, limit=0), 0: dict(SMALL, codewords=0)}, beats)
    expect(summary(items) == [marker(3, framing=True, config=True), marker(0, config=True)], summary(items))
    expect([item.beats()[0].user for item in items] == [0x1A0003, 0x120000],
           [f"{item.beats()[0].user:06x}" for item in items])
    expect(decoder.counters == counters(framing=1, config=2), decoder.counters)


def stray_job(job, count, last=True):
    beats = stream.stray_beats(count, job=job, seed=count)
    beats[0].first = True
    beats[-1].last = last
    return beats


@check
def stream_early_tlast():
    job = small_job(4, 220)

    # tlast in the middle of codeword 1
    beats = job.beats[:16]
    beats[-1].last = True
    decoder, items = run_stream({4: job.entry}, beats)
    expect(summary(items) == [codeword(4, 0), marker(4, framing=True)], summary(items))
    expect(items[1].beats()[0].user == 0xA0004, f"marker tuser {items[1].beats()[0].user:06x}")
    expect(decoder.counters == counters(codewords=1, framing=1), decoder.counters)

    # tlast on the last beat of codeword 1, so codeword 1 is complete
    job = small_job(4, 220)
    beats = job.beats[:23]
    beats[-1].last = True
    decoder, items = run_stream({4: job.entry}, beats)
    expect(summary(items) == [codeword(4, 0), codeword(4, 1), marker(4, framing=True)], summary(items))
    expect(decoder.counters == counters(codewords=2, framing=1), decoder.counters)
    expect(np.array_equal(items[1].info_bits, job.info[1]), "codeword 1 bits")


@check
def stream_missing_tlast():
    first = small_job(6, 230)
    second = small_job(7, 231)
    first.beats[-1].last = False

    # Dropped up to the next tlast
    tail = stream.stray_beats(2, job=6)
    tail[-1].last = True
    decoder, items = run_stream({6: first.entry, 7: second.entry}, first.beats + tail + second.beats)
    expected = [codeword(6, 0), codeword(6, 1), codeword(6, 2), marker(6, framing=True),
                codeword(7, 0), codeword(7, 1), codeword(7, 2, True)]
    expect(summary(items) == expected, summary(items))
    expect(decoder.counters == counters(codewords=6, framing=1), decoder.counters)
    expect(items[3].last_input_beat == 36, f"marker after beat {items[3].last_input_beat}")

    # Dropped up to the next first flag, which starts a job
    tail = stream.stray_beats(2, job=6)
    decoder, items = run_stream({6: first.entry, 7: second.entry}, first.beats + tail + second.beats)
    expect(summary(items) == expected, summary(items))
    expect(decoder.counters == counters(codewords=6, framing=1), decoder.counters)

    # Nothing after it: the marker waits. When the count is made is not fixed, so it is not checked
    decoder, items = run_stream({6: first.entry}, first.beats)
    expect(summary(items) == expected[:3], summary(items))
    expect(decoder.state == decoder.DROPPING and decoder.counters["codewords"] == 3, "open drop")

    # Beats after the tlast that ends the drop are outside a job
    tail = stream.stray_beats(4, job=6)
    tail[1].last = True
    decoder, items = run_stream({6: first.entry, 7: second.entry}, first.beats + tail + second.beats)
    expect(summary(items) == expected, summary(items))
    expect(decoder.counters == counters(codewords=6, framing=2), decoder.counters)


@check
def stream_first_inside():
    first = small_job(8, 240)
    second = small_job(9, 241)
    beats = first.beats[:16] + second.beats
    decoder, items = run_stream({8: first.entry, 9: second.entry}, beats)
    expect(summary(items) == [codeword(8, 0), marker(8, framing=True), codeword(9, 0), codeword(9, 1),
                              codeword(9, 2, True)], summary(items))
    expect(decoder.counters == counters(codewords=4, framing=1), decoder.counters)
    for item, bits in zip(items[2:], second.info):
        expect(np.array_equal(item.info_bits, bits), f"job 9 codeword {item.index}")


@check
def stream_outside():
    first = small_job(10, 250)
    second = small_job(11, 251)

    # Runs: lone (3 beats), between[0:2] ended by tlast, between[2] ended by a first flag
    lone = stream.stray_beats(3, job=10)
    between = stream.stray_beats(3, job=11)
    between[1].last = True
    beats = lone + first.beats + between + second.beats
    decoder, items = run_stream({10: first.entry, 11: second.entry}, beats)
    expect(summary(items) == [codeword(10, 0), codeword(10, 1), codeword(10, 2, True), codeword(11, 0),
                              codeword(11, 1), codeword(11, 2, True)], summary(items))
    expect(decoder.counters == counters(codewords=6, framing=3), decoder.counters)
    expect(decoder.irq_status == stream.IRQ_JOB_END | stream.IRQ_FRAMING, decoder.irq_status)

    # Every beat with tlast ends its run, so four such beats are four runs
    beats = stream.stray_beats(4, job=10)
    for beat in beats:
        beat.last = True
    decoder, items = run_stream({}, beats)
    expect(items == [] and decoder.counters == counters(framing=4), decoder.counters)

    # A run ended by tlast just before a job, then a run after the job's own tlast
    before = stream.stray_beats(2, job=10)
    before[-1].last = True
    after = stream.stray_beats(3, job=10)
    beats = before + first.beats + after
    decoder, items = run_stream({10: first.entry}, beats)
    expect(summary(items) == [codeword(10, 0), codeword(10, 1), codeword(10, 2, True)], summary(items))
    expect(decoder.counters == counters(codewords=3, framing=2), decoder.counters)

    # Fed in pieces: a run goes on across calls until its tlast
    decoder = stream.Decoder({})
    pieces = [stream.stray_beats(2), stream.stray_beats(2), stream.stray_beats(1), stream.stray_beats(2)]
    pieces[1][1].last = True
    pieces[2][0].last = True
    framing = []
    for piece in pieces:
        decoder.run(piece)
        framing.append(decoder.counters["framing"])
    expect(framing == [1, 1, 2, 3], framing)


def error_counts(decoder):
    return [(error.counter, error.kind, error.beat, error.cycles) for error in decoder.error_counts]


@check
def stream_count_cycles():
    first = small_job(8, 260)
    second = small_job(9, 261)
    refused_entry = dict(SMALL, limit=0)

    # One count per error, made 4 cycles after the beat that reveals it. Beats are edited on
    # copies of the jobs.
    beats = small_job(8, 260).beats[:16]
    beats[-1].last = True
    decoder, _ = run_stream({8: first.entry}, beats)
    expect(error_counts(decoder) == [("framing", "early_tlast", 15, 4)], error_counts(decoder))

    beats = small_job(8, 260).beats
    beats[-1].last = False
    decoder, _ = run_stream({8: first.entry, 9: second.entry},
                            beats + stream.stray_beats(2, job=8) + second.beats)
    expect(error_counts(decoder) == [("framing", "missing_tlast", 34, 4)], error_counts(decoder))

    decoder, _ = run_stream({8: first.entry, 9: second.entry}, first.beats[:16] + second.beats)
    expect(error_counts(decoder) == [("framing", "first_inside", 16, 4)], error_counts(decoder))

    decoder, _ = run_stream({8: first.entry}, first.beats + stream.stray_beats(3, job=8))
    expect(error_counts(decoder) == [("framing", "outside_job", 35, 4)], error_counts(decoder))

    # A refused entry counts at its first beat, whether or not tlast has come
    decoder, _ = run_stream({3: refused_entry}, stray_job(3, 3, last=False))
    expect(error_counts(decoder) == [("config", "refused", 0, 4)], error_counts(decoder))

    # Two framing errors on one beat count a cycle apart, a refused entry beside one does not
    opener = stream.stray_beats(1, job=9)
    opener[0].first = True
    opener[0].last = True
    decoder, _ = run_stream({8: first.entry, 9: second.entry}, first.beats[:16] + opener)
    expect(error_counts(decoder) == [("framing", "first_inside", 16, 4), ("framing", "early_tlast", 16, 5)],
           error_counts(decoder))
    decoder, _ = run_stream({8: first.entry, 3: refused_entry}, first.beats[:16] + stray_job(3, 1))
    expect(error_counts(decoder) == [("framing", "first_inside", 16, 4), ("config", "refused", 16, 4)],
           error_counts(decoder))

    # Beats of a short job are marked, and whether the job stays open after each
    expect(not stream.short_job(SMALL), "an entry with no puncturing is short")
    code = CODES[0]
    short = dict(SMALL, codewords=2, shorten_base=code["k"] - 97, shorten_extra=0,
                 puncture_base=code["n"] - code["k"] - 97)
    expect(stream.short_job(short) and not stream.short_job(dict(short, puncture_base=1)), "short entry")
    job = stream.make_job(5, short, seed=262, ebn0_db=8.0)
    decoder, _ = run_stream({5: short}, stream.stray_beats(1, job=5) + job.beats)
    framing = [(beat.short_job, beat.open_after) for beat in decoder.beat_framing]
    expect(framing == [(False, False)] + [(True, True)] * (len(job.beats) - 1) + [(True, False)], framing)


@check
def stream_criterion_fail():
    # Weak zeros around one strong 1, which a single iteration cannot settle
    entry = dict(SMALL, limit=1, codewords=2)
    llrs = []
    for index in range(2):
        counts = stream.codeword_counts(entry, index)
        values = np.ones(counts.llrs, dtype=int)
        values[0] = -127
        llrs.append(values)
    job = stream.make_job(12, entry, seed=260, llrs=llrs)
    decoder, items = run_stream({12: job.entry}, job.beats)
    expect([(item.result.criterion, item.result.iterations) for item in items] == [(False, 1)] * 2,
           [(item.result.criterion, item.result.iterations) for item in items])
    expect(decoder.counters == counters(codewords=2, criterion_fail=2), decoder.counters)
    expect(decoder.irq_status == stream.IRQ_JOB_END | stream.IRQ_CRITERION_FAIL, decoder.irq_status)
    expect(items[1].beats()[0].user == 12 | 29 << 4 | 1 << 13 | 1 << 17, "tuser")


@check
def case_files():
    first = small_job(13, 270)
    second = small_job(14, 271, length=1, rate=2, shorten_base=100, shorten_extra=0, early_stop=0,
                       limit=3, codewords=2)
    refused_beats = stray_job(15, 2)
    beats = first.beats + stream.stray_beats(1) + refused_beats + second.beats
    entries = {13: first.entry, 14: second.entry, 15: dict(SMALL, length=3)}
    with tempfile.TemporaryDirectory() as folder:
        case_files_in(pathlib.Path(folder), first, second, beats, entries)


def case_files_in(folder, first, second, beats, entries):
    decoder, items = stream.build_case(folder, [first, second], {15: entries[15]}, beats)

    # Job table
    writes = [line.split() for line in (folder / "jobs.txt").read_text().splitlines()]
    expect(len(writes) == 15, f"{len(writes)} writes")
    expect(writes[5] == ["2c0", "00000039"], f"JOB_CFG(14) {writes[5]}")
    expect(writes[7] == ["2c8", "00000064"], f"JOB_SHORTEN(14) {writes[7]}")
    expect(writes[10] == ["2e0", "00000163"], f"JOB_CFG(15) {writes[10]}")
    expect(writes[2] == ["2a8", "00010127"], f"JOB_SHORTEN(13) {writes[2]}")

    # Input beats
    lines = [line.split() for line in (folder / "input.txt").read_text().splitlines()]
    expect(len(lines) == len(beats), "input beat count")
    for line, beat in zip(lines, beats):
        data = int(line[0], 16)
        expect(len(line[0]) == 64 and len(line[1]) == 2 and line[2] in "01", f"format {line}")
        lanes = [(data >> (8 * lane) & 0xFF) for lane in range(32)]
        expect([value - 256 if value > 127 else value for value in lanes] == list(beat.lanes), "lanes")
        expect(int(line[1], 16) == beat.job | beat.first << 4 and int(line[2]) == beat.last, "tuser, tlast")

    # Expected beats
    lines = [line.split() for line in (folder / "expected.txt").read_text().splitlines()]
    meta = json.loads((folder / "meta.json").read_text())
    expect(summary(items) == [codeword(13, 0), codeword(13, 1), codeword(13, 2, True), marker(15, config=True),
                              codeword(14, 0), codeword(14, 1, True)], summary(items))
    expect(len(lines) == 1 + 1 + 1 + 1 + 7 + 7 and meta["output_beats"] == len(lines), "output beat count")
    expect(all(len(line[0]) == 32 and len(line[1]) == 6 for line in lines), "output format")
    expect(int(lines[3][1], 16) == 0x12000F and lines[3][0] == "0" * 32, "marker line")
    bits = []
    for line in lines[4:11]:
        data = int(line[0], 16)
        bits += [data >> v & 1 for v in range(int(line[1], 16) >> 4 & 0xFF)]
    expect(bits == list(second.info[0]), "bits of job 14 codeword 0")
    expect([int(line[2]) for line in lines[4:11]] == [0] * 6 + [1], "tlast of job 14 codeword 0")

    # Meta
    expect(meta["counters"] == counters(codewords=5, framing=1, config=1) == decoder.counters, meta["counters"])
    expect(meta["items"] == 6 and meta["codewords"] == 5 and meta["input_beats"] == len(beats), "meta counts")
    described = meta["item_list"][4]
    expect((described["code"], described["limit"], described["early_stop"], described["index"],
            described["first_output_beat"], described["output_beats"]) == (6, 3, False, 0, 4, 7), described)
    expect(described["last_input_beat"] == 35 + 1 + 2 + 38 - 1, described["last_input_beat"])

    # A case may not end while beats are dropped
    open_end = beats[:-1] + [dataclasses.replace(beats[-1], last=False)]
    try:
        stream.build_case(folder / "open_end", [first, second], {15: entries[15]}, open_end)
    except ValueError:
        pass
    else:
        raise AssertionError("a case ending in a drop was written")


def main(names):
    names = names or list(CHECKS)
    failed = []
    for name in names:
        begin = time.time()
        try:
            CHECKS[name]()
            print(f"PASS {name} ({time.time() - begin:.1f} s)")
        except Exception:
            failed.append(name)
            print(f"FAIL {name} ({time.time() - begin:.1f} s)")
            traceback.print_exc(file=sys.stdout)
    print(f"{len(names) - len(failed)} of {len(names)} checks passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))

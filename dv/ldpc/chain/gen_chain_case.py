#!/usr/bin/env python3
"""Builds one case of the chained detector and decoder testbench from a JSON description."""
import argparse
import json
import math
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv/model"))
sys.path.insert(0, str(ROOT / "dv/ldpc/model"))

import gen_case  # noqa: E402
import lsd_model as detector  # noqa: E402
import lsd_ldpc_encoder as encoder  # noqa: E402
import lsd_ldpc_stream as stream  # noqa: E402

NUM_CORES = 2
STORE_DEPTH = 64
LANES = 32
DECODER_FIELDS = ("length", "rate", "limit", "early_stop")


def fail(message):
    sys.exit(f"gen_chain_case: {message}")


# Deparsing

def deparse_lanes(nt, modulation):
    """Detector LLR lane of every bit of one vector, in codeword order.

    The bits of a vector go to the streams in blocks of B (bits per dimension), one block per
    stream in turn, as the stream parser of IEEE Std 802.11-2020 does with s = B. The first pass
    over the streams fills their I dimensions and the second their Q dimensions, and the bits of
    a block sit in a dimension's lanes MSB of the Gray label first.
    """
    width = detector.bits_per_dim(modulation)
    lanes = []
    for block in range(2 * nt):
        stream_number = block % nt
        half = block // nt
        lanes.extend(8 * stream_number + half * width + bit for bit in range(width))
    return lanes


def symbol_indices(bits, nt, modulation):
    """PAM indices (I, Q) of every stream for the bits of one vector in codeword order."""
    width = detector.bits_per_dim(modulation)
    gray = np.zeros((nt, 2), dtype=np.int64)
    for position, lane in enumerate(deparse_lanes(nt, modulation)):
        stream_number, offset = divmod(lane, 8)
        half, bit = divmod(offset, width)
        gray[stream_number, half] |= int(bits[position]) << (width - 1 - bit)

    # Inverse Gray code
    index = gray.copy()
    shift = gray >> 1
    while shift.any():
        index ^= shift
        shift >>= 1
    return index


class ChosenSymbols:
    """Stands in for the generator's random source so that make_vector sends chosen symbols."""

    def __init__(self, rng, index):
        self.rng = rng
        self.index = index

    def integers(self, low, high, size):
        if low != 0 or np.any(self.index >= high) or tuple(size) != self.index.shape:
            raise ValueError("chosen symbols do not fit the constellation")
        return self.index

    def standard_normal(self, size):
        return self.rng.standard_normal(size)


# One job: coded bits through the detector

def decoder_entry(job):
    settings = dict(job["decoder"])
    codewords = settings.pop("codewords")
    entry = {name: settings.pop(name) for name in DECODER_FIELDS if name in settings}
    entry["codewords"] = codewords
    for name in ("shorten", "puncture", "repeat"):
        base, extra = encoder.split_count(settings.pop(name, 0), codewords)
        entry[f"{name}_base"] = base
        entry[f"{name}_extra"] = extra
    if settings:
        fail(f"unknown decoder settings {sorted(settings)}")
    entry = stream.make_entry(**entry)
    if stream.refused(entry):
        fail(f"decoder entry {entry} would be refused")
    return entry


def build_job(rng, job, number):
    cfg = dict(job["cfg"])
    cfg.setdefault("nr", cfg["nt"])
    cfg.setdefault("llr_shift", 0)
    cfg.setdefault("llr_clip", 127)
    gen_case.check_cfg(cfg)
    nt, modulation = cfg["nt"], cfg["modulation"]
    entry = decoder_entry(job)
    code = stream.code_of(entry)

    # Information bits and transmitted words
    info = []
    sent = []
    counts = []
    for index in range(entry["codewords"]):
        count = stream.codeword_counts(entry, index)
        bits = rng.integers(0, 2, count.info_bits).astype(np.uint8)
        info.append(bits)
        sent.append(encoder.transmit(code, bits, count.shorten, count.puncture, count.repeat))
        counts.append(count.llrs)

    # Random bits fill the last vector
    per_vector = 2 * detector.bits_per_dim(modulation) * nt
    coded = np.concatenate(sent)
    vectors = math.ceil(len(coded) / per_vector)
    fill = rng.integers(0, 2, vectors * per_vector - len(coded)).astype(np.uint8)
    coded = np.concatenate([coded, fill])

    # Channels of the job's subcarriers
    subcarriers = [int(v) for v in rng.choice(STORE_DEPTH, job.get("subcarriers", 16),
                                               replace=False)]
    nv = gen_case.noise_variance(job, nt)
    chan_lines, store, channels = gen_case.channel_rows(rng, job, cfg, job["cfg_index"],
                                                        subcarriers, nv, False)

    # Vectors, their LLRs from the detector's model, and the deparsed stream
    vec_lines = []
    llr_lines = []
    deparsed = []
    lanes = deparse_lanes(nt, modulation)
    for vector in range(vectors):
        subcarrier = subcarriers[vector % len(subcarriers)]
        chosen = symbol_indices(coded[vector * per_vector:(vector + 1) * per_vector], nt,
                                modulation)
        y, index = gen_case.make_vector(ChosenSymbols(rng, chosen), channels[subcarrier], nv, cfg)
        if index != chosen.tolist():
            fail("the vector does not carry the chosen symbols")
        last = int(vector == vectors - 1)
        vec_lines.append(f"{gen_case.pack_elements(y):032x} {subcarrier:03x} {last}")

        llr, error = detector.detect_vector(store[subcarrier], True, y, cfg)
        beat = 0
        for lane, value in enumerate(llr):
            beat |= (value & 0xFF) << (8 * lane)
        llr_lines.append(f"{beat:064x} {error << 10 | subcarrier:03x} {last}")
        deparsed.extend(llr[lane] for lane in lanes)

    # Decoder input, codeword by codeword
    received = []
    start = 0
    for count in counts:
        received.append(np.array(deparsed[start:start + count], dtype=np.int32))
        start += count
    decoder_job = stream.make_job(job["decoder_job"], entry, info=info, llrs=received)
    for index, word in enumerate(sent):
        if not np.array_equal(decoder_job.sent[index], word):
            fail(f"job {number} codeword {index} encodes differently in the decoder's job builder")

    # Hard decisions of the detector, against the transmitted bits
    raw_errors = [int(np.sum((llrs < 0) != (word == 1))) for llrs, word in zip(received, sent)]

    return {
        "cfg": cfg,
        "entry": entry,
        "decoder_job": decoder_job,
        "chan_lines": chan_lines,
        "vec_lines": vec_lines,
        "llr_lines": llr_lines,
        "counts": counts,
        "vectors": vectors,
        "nv": nv,
        "subcarriers": subcarriers,
        "raw_errors": raw_errors,
    }


# Case

def generate(case, out):
    rng = np.random.default_rng(case.get("seed", 1))
    out.mkdir(parents=True, exist_ok=True)
    built = []
    detector_table = {}
    decoder_table = {}
    for number, job in enumerate(case["jobs"]):
        result = build_job(rng, job, number)
        word = gen_case.cfg_word(result["cfg"])
        if detector_table.setdefault(job["cfg_index"], word) != word:
            fail(f"detector entry {job['cfg_index']} used with two values")
        if decoder_table.setdefault(job["decoder_job"], result["entry"]) != result["entry"]:
            fail(f"decoder entry {job['decoder_job']} used with two values")
        built.append(result)

    # Chained decoder model
    beats = [beat for result in built for beat in result["decoder_job"].beats]
    decoder = stream.Decoder(decoder_table)
    items = decoder.run(beats)
    stream.write_case(out, decoder_table, beats, items, decoder.counters, decoder.irq_status)
    codewords = [item for item in items if not item.marker]
    if len(codewords) != len(items) or len(codewords) != sum(r["entry"]["codewords"] for r in built):
        fail("the decoder model does not give one item per codeword")

    # Per codeword results, and the transmitted bits in the layout of the output beats
    sent_lines = []
    described = []
    position = 0
    for number, (job, result) in enumerate(zip(case["jobs"], built)):
        for index, info in enumerate(result["decoder_job"].info):
            item = codewords[position]
            position += 1
            decoded = np.asarray(item.info_bits)
            errors = int(np.sum(decoded != info))
            if job.get("clean") and (errors or not item.result.criterion):
                fail(f"job {number} codeword {index} is not clean: {errors} bit errors, criterion "
                     f"{item.result.criterion}, {result['raw_errors'][index]} detector errors")
            for chunk in range(math.ceil(len(info) / stream.OUT_BITS)):
                bits = info[chunk * stream.OUT_BITS:(chunk + 1) * stream.OUT_BITS]
                data = int("".join("1" if bit else "0" for bit in bits[::-1]), 2)
                sent_lines.append(f"{data:032x} {len(bits):02x}")
            described.append({"job": number, "codeword": index,
                              "detector_errors": result["raw_errors"][index],
                              "decoded_errors": errors, "criterion": bool(item.result.criterion),
                              "iterations": item.result.iterations})

        # The low-SNR jobs must give the decoder something to correct
        if job.get("work"):
            if sum(result["raw_errors"]) == 0:
                fail(f"job {number} has no detector bit errors, so the decoder has no work")
            if all(item["iterations"] == 1 for item in described if item["job"] == number):
                fail(f"job {number} decodes every codeword in one iteration")

    (out / "sent.txt").write_text("".join(line + "\n" for line in sent_lines))

    # Detector stimulus and expected LLRs
    (out / "apb.txt").write_text("".join(
        f"W {gen_case.CFG_BASE + 16 * index:03x} {word:08x}\n"
        for index, word in sorted(detector_table.items())))
    (out / "chan.txt").write_text("".join(line + "\n" for r in built for line in r["chan_lines"]))
    (out / "vec.txt").write_text("".join(line + "\n" for r in built for line in r["vec_lines"]))
    (out / "llr.txt").write_text("".join(line + "\n" for r in built for line in r["llr_lines"]))

    # Deparser settings: one line per job, then the LLR count of each codeword
    lines = []
    for job, result in zip(case["jobs"], built):
        cfg = result["cfg"]
        lines.append(f"J {job['decoder_job']} {cfg['nt']} {detector.bits_per_dim(cfg['modulation'])} "
                     f"{result['vectors']} {len(result['counts'])}")
        lines.extend(f"C {count}" for count in result["counts"])
    (out / "deparse.txt").write_text("".join(line + "\n" for line in lines))

    clean = all(job.get("clean", False) for job in case["jobs"])
    summary = {
        "clean": int(clean),
        "vectors": sum(r["vectors"] for r in built),
        "detector_jobs": len(built),
        "codewords": decoder.counters["codewords"],
        "criterion_fail": decoder.counters["criterion_fail"],
    }
    (out / "summary.txt").write_text("".join(f"{key} {value}\n" for key, value in summary.items()))
    chain = {"jobs": [{"cfg": r["cfg"], "entry": r["entry"], "nv": r["nv"], "vectors": r["vectors"],
                       "subcarriers": r["subcarriers"]} for r in built],
             "results": described, **summary}
    (out / "chain.json").write_text(json.dumps(chain, indent=1) + "\n")
    return chain


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    case = json.loads(pathlib.Path(args.case).read_text())
    chain = generate(case, pathlib.Path(args.out))
    for item in chain["results"]:
        print(f"{args.case}: job {item['job']} codeword {item['codeword']}: "
              f"{item['detector_errors']} detector bit errors, {item['iterations']} iterations, "
              f"criterion {int(item['criterion'])}, {item['decoded_errors']} decoded bit errors")


if __name__ == "__main__":
    main()

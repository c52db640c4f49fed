#!/usr/bin/env python3
"""Writes the stimulus and expected files of a top-level case.

Case fields: seed, num_cores, jobs (cfg_index, cfg, subcarriers, vectors, snr_db, channel,
unloaded, junk, nv, h), described in the README of the cases folder.
"""

import argparse
import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import lsd_model as model  # noqa: E402

STORE_DEPTH = 1024
CFG_BASE = 0x100
CHANNELS = ("rayleigh", "identical_columns", "zero_noise", "full_scale_noise")


def cfg_word(cfg):
    return (cfg["nt"] | cfg["nr"] << 4 | cfg["modulation"] << 8 | cfg["k"] << 12
            | cfg["llr_shift"] << 16 | cfg["llr_clip"] << 24)


def check_cfg(cfg):
    legal = (1 <= cfg["nt"] <= 4 and cfg["nt"] <= cfg["nr"] <= 4 and 0 <= cfg["modulation"] <= 3
             and 4 <= cfg["k"] <= 12 and 0 <= cfg["llr_shift"] <= 15
             and 0 <= cfg["llr_clip"] <= 127)
    if not legal:
        raise ValueError(f"illegal configuration {cfg}")


def quantise(values, fraction, width):
    scaled = np.floor(np.asarray(values) * (1 << fraction) + 0.5)
    low = -(1 << (width - 1))
    return np.clip(scaled, low, -low - 1).astype(np.int64)


def complex_field(value):
    return ((int(value[1]) & 0xFFF) << 12) | (int(value[0]) & 0xFFF)


def pack_elements(values):
    word = 0
    for index, value in enumerate(values):
        word |= complex_field(value) << (24 * index)
    return word


def random_bits(rng, width):
    if width <= 0:
        return 0
    return int.from_bytes(rng.bytes((width + 7) // 8), "little") & ((1 << width) - 1)


# Channels and noise

def make_channel(rng, job, nt, nr):
    kind = job.get("channel", "rayleigh")
    if "h" in job:
        return np.array(job["h"], dtype=np.int64).reshape(nr, nt, 2)
    gauss = rng.standard_normal((nr, nt, 2)) * np.sqrt(0.5) * 0.5
    if kind == "identical_columns":
        gauss[:, :, :] = gauss[:, :1, :]
    return quantise(gauss, 8, 12)


def noise_variance(job, nt):
    if "nv" in job:
        return int(job["nv"])
    kind = job.get("channel", "rayleigh")
    if kind == "zero_noise":
        return 0
    if kind == "full_scale_noise":
        return 0xFFFF
    nv = nt * 0.25 / 10 ** (job["snr_db"] / 10)
    return int(min(0xFFFF, max(0, np.floor(nv * (1 << 14) + 0.5))))


def make_vector(rng, h, nv, cfg):
    nt, nr, modulation = cfg["nt"], cfg["nr"], cfg["modulation"]
    m = model.points(modulation)
    amplitude = model.A_Q[modulation] / 65536
    index = rng.integers(0, m, size=(nt, 2))
    x = (2 * index - (m - 1)) * amplitude
    x = x[:, 0] + 1j * x[:, 1]
    hc = (h[:, :, 0] + 1j * h[:, :, 1]) / 256
    noise = (rng.standard_normal(nr) + 1j * rng.standard_normal(nr)) * np.sqrt(nv / 2 / (1 << 14))
    y = hc @ x + noise
    yq = quantise(np.stack([y.real, y.imag], axis=1), 8, 12)
    return [(int(re), int(im)) for re, im in yq], index.tolist()


# Case

def generate(case, out):
    rng = np.random.default_rng(case.get("seed", 1))
    num_cores = case.get("num_cores", model.NUM_CORES)
    out.mkdir(parents=True, exist_ok=True)

    apb = {}
    chan_lines = []
    vec_lines = []
    llr_lines = []
    vectors_meta = []
    schedule_input = []
    jobs_meta = []

    for job_number, job in enumerate(case["jobs"]):
        cfg = dict(job["cfg"])
        cfg.setdefault("llr_shift", 0)
        cfg.setdefault("llr_clip", 127)
        check_cfg(cfg)
        if job.get("channel", "rayleigh") not in CHANNELS:
            raise ValueError(f"unknown channel {job['channel']}")
        nt, nr = cfg["nt"], cfg["nr"]
        cfg_index = job.get("cfg_index", 0)
        word = cfg_word(cfg)
        if apb.get(cfg_index, word) != word:
            raise ValueError(f"configuration entry {cfg_index} used with two values")
        apb[cfg_index] = word
        junk = job.get("junk", False)

        # subcarriers and their channel store entries
        subcarriers = job.get("subcarriers", 16)
        if isinstance(subcarriers, int):
            subcarriers = [int(v) for v in rng.choice(STORE_DEPTH, subcarriers, replace=False)]
        nv = noise_variance(job, nt)
        store = {}
        channels = {}
        for matrix, subcarrier in enumerate(subcarriers):
            h = make_channel(rng, job, nt, nr)
            entry = model.qr_fixed([[tuple(h[i][j]) for j in range(nt)] for i in range(nr)],
                                   nv, cfg["modulation"], nt, nr)
            store[subcarrier] = model.unpack_entry(model.pack_entry(entry))
            channels[subcarrier] = h
            for row in range(nr):
                elements = [h[row][j] for j in range(nt)]
                data = pack_elements(elements)
                if row == 0:
                    data |= nv << 96
                if junk:
                    for j in range(nt, 4):
                        data |= random_bits(rng, 24) << (24 * j)
                    data |= random_bits(rng, 16) << 112
                    if row:
                        data |= random_bits(rng, 16) << 96
                user_index = cfg_index
                if junk and (matrix or row):
                    user_index = int(rng.integers(0, 16))
                last = int(matrix == len(subcarriers) - 1 and row == nr - 1)
                chan_lines.append(f"{data:032x} {user_index << 10 | subcarrier:04x} {last}")

        # vectors
        count = job["vectors"]
        unloaded = set(int(v) for v in rng.choice(count, job.get("unloaded", 0), replace=False))
        free = sorted(set(range(STORE_DEPTH)) - set(subcarriers))
        loaded_list = sorted(store)
        p, ii, latency, _ = model.figures(nt, cfg["modulation"], cfg["k"], num_cores)
        for number in range(count):
            is_loaded = number not in unloaded
            if is_loaded:
                subcarrier = loaded_list[int(rng.integers(0, len(loaded_list)))]
                h = channels[subcarrier]
            else:
                subcarrier = free[int(rng.integers(0, len(free)))]
                h = make_channel(rng, {}, nt, nr)
            y, sent = make_vector(rng, h, nv, cfg)
            data = pack_elements(y)
            if junk:
                data |= random_bits(rng, 128 - 24 * nr) << (24 * nr)
            last = int(number == count - 1)
            vec_lines.append(f"{data:032x} {subcarrier:03x} {last}")

            llr, error = model.detect_vector(store.get(subcarrier), is_loaded, y, cfg)
            beat = 0
            for lane, value in enumerate(llr):
                beat |= (value & 0xFF) << (8 * lane)
            llr_lines.append(f"{beat:064x} {error << 10 | subcarrier:03x} {last} {latency}")

            vectors_meta.append({"job": job_number, "subcarrier": subcarrier,
                                 "loaded": is_loaded, "cfg_index": cfg_index,
                                 "sent": sent, "p": p, "ii": ii, "l": latency})
            schedule_input.append({"cfg": cfg})

        jobs_meta.append({"cfg_index": cfg_index, "cfg": cfg, "nv": nv,
                          "subcarriers": subcarriers, "matrices": len(subcarriers),
                          "vectors": count, "p": p, "ii": ii, "l": latency})

    # back-to-back acceptance for both start parities
    spacing = {}
    for parity in (0, 1):
        for item in schedule_input:
            item.pop("present", None)
        schedule_input[0]["present"] = parity
        accepted = model.schedule(schedule_input, num_cores)
        spacing[str(parity)] = [0] + [accepted[v]["accept"] - accepted[v - 1]["accept"]
                                      for v in range(1, len(accepted))]
    bank_dependent = []
    first = 0
    for job_number, job in enumerate(jobs_meta):
        if job_number >= 2:
            bank_dependent.append(first)
        first += job["vectors"]

    meta = {
        "num_cores": num_cores,
        "jobs": jobs_meta,
        "channel_beats": len(chan_lines),
        "vector_beats": len(vec_lines),
        "llr_beats": len(llr_lines),
        "apb_writes": len(apb),
        "vectors": vectors_meta,
        "accept_spacing": spacing,
        "accept_spacing_bank_dependent": bank_dependent,
    }

    (out / "apb.txt").write_text("".join(f"W {CFG_BASE + 16 * index:03x} {word:08x}\n"
                                         for index, word in sorted(apb.items())))
    (out / "chan.txt").write_text("".join(line + "\n" for line in chan_lines))
    (out / "vec.txt").write_text("".join(line + "\n" for line in vec_lines))
    (out / "llr.txt").write_text("".join(line + "\n" for line in llr_lines))
    (out / "meta.json").write_text(json.dumps(meta, indent=1) + "\n")
    return meta


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    case = json.loads(pathlib.Path(args.case).read_text())
    meta = generate(case, pathlib.Path(args.out))
    print(f"{args.case}: {meta['channel_beats']} channel beats, {meta['vector_beats']} vectors")


if __name__ == "__main__":
    main()

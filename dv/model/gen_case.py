#!/usr/bin/env python3
"""Writes the stimulus and expected files of a top-level case.

The case fields are described in the README of the cases folder.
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


# Corner-case events of one vector, so that a case can assert that it reaches what it is for

def vector_events(entry, y, cfg):
    nt, modulation = cfg["nt"], cfg["modulation"]
    m = model.points(modulation)
    width = model.bits_per_dim(modulation)
    depth = 2 * nt
    z_real = model.rotate(entry, y, nt, cfg["nr"])
    rr = model.real_r(entry, nt)
    history = model.search(z_real, rr, nt, modulation, cfg["k"], levels=True)
    events = set()

    # parents of every level with the row they expand
    parents = [[(0, 0, z_real[depth - 1])]] + history[:-1]
    for level, nodes in enumerate(parents, start=1):
        rho = rr[depth - level][depth - level]
        if rho == 0:
            events.add("zero_rho")
            continue
        for _, _, b in nodes:
            if any(b == rho * (2 * j + 2 - m) for j in range(m - 1)):
                events.add("midpoint")
            if any(b == rho * model.symbol(x, m) for x in range(m)):
                events.add("lattice")
    for nodes in history:
        peds = [node[0] for node in nodes]
        if len(set(peds)) < len(peds):
            events.add("ped_tie")

    # a lane whose bit is the same in every candidate has no counter-hypothesis
    for stream in range(nt):
        for q in range(2 * width):
            bits = set()
            for _, label, _ in history[-1]:
                index = model.candidate_points(label, nt)
                row = 2 * entry["perm"].index(stream) + (1 if q >= width else 0)
                x = index[row]
                gray = x ^ (x >> 1)
                bits.add((gray >> (width - 1 - q % width)) & 1)
            if len(bits) == 1:
                events.add("clip")
    return events


# Case

RESET_WORD = cfg_word({"nt": 1, "nr": 1, "modulation": 0, "k": 4, "llr_shift": 0,
                       "llr_clip": 127})
EVENTS = ("clip", "midpoint", "lattice", "zero_rho", "ped_tie")
ENDS = ("none", "flush", "reset")
# Ways traffic meets a reset release, and the entry that the testbench writes at it
RELEASES = ("cycle0", "in_reset", "held")
RELEASE_ENTRY = 15
RELEASE_WORD = cfg_word({"nt": 2, "nr": 2, "modulation": 1, "k": 8, "llr_shift": 0,
                         "llr_clip": 127})


def channel_rows(rng, job, cfg, cfg_index, subcarriers, nv, junk):
    """Row beats of one channel job with its framing errors, and the entries it loads."""
    nt, nr = cfg["nt"], cfg["nr"]
    dropped_rows = set(job.get("drop_row", []))
    short_last = job.get("short_last", False)
    if (dropped_rows or short_last) and nr < 2:
        raise ValueError("a matrix can lose a row only with Nr >= 2")
    lines = []
    store = {}
    channels = {}
    for matrix, subcarrier in enumerate(subcarriers):
        h = make_channel(rng, job, nt, nr)
        channels[subcarrier] = h
        final = matrix == len(subcarriers) - 1
        rows = nr
        if matrix in dropped_rows:
            if final:
                raise ValueError("drop_row on the last matrix is a short matrix, use short_last")
            if subcarriers[matrix + 1] == subcarrier:
                raise ValueError("drop_row needs a different subcarrier on the next matrix")
            rows = nr - 1
        if final and short_last:
            rows = nr - 1
        if rows == nr:
            entry = model.qr_fixed([[tuple(h[i][j]) for j in range(nt)] for i in range(nr)],
                                   nv, cfg["modulation"], nt, nr)
            store[subcarrier] = model.unpack_entry(model.pack_entry(entry))
        for row in range(rows):
            data = pack_elements([h[row][j] for j in range(nt)])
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
            last = int(final and row == rows - 1)
            lines.append(f"{data:032x} {user_index << 10 | subcarrier:04x} {last}")
    return lines, store, channels


def generate(case, out):
    rng = np.random.default_rng(case.get("seed", 1))
    num_cores = case.get("num_cores", model.NUM_CORES)
    store_depth = case.get("store_depth", STORE_DEPTH)
    if store_depth & (store_depth - 1) or not 2 <= store_depth <= STORE_DEPTH:
        raise ValueError(f"store depth {store_depth} is not a power of two up to {STORE_DEPTH}")
    out.mkdir(parents=True, exist_ok=True)
    epochs = case.get("epochs", [{"jobs": case.get("jobs", []),
                                  "expect_held": case.get("expect_held", [])}])

    apb = {}
    apb_lines = []
    chan_lines = []
    vec_lines = []
    llr_lines = []
    vectors_meta = []
    jobs_meta = []
    epochs_meta = []
    # A first epoch with a release starts at the reset like the epoch after a mid-run reset
    previous_end = "reset" if epochs[0].get("release") else "none"

    for epoch_number, epoch in enumerate(epochs):
        release = epoch.get("release", "cycle0" if previous_end == "reset" else None)
        if release is not None and (previous_end != "reset" or release not in RELEASES):
            raise ValueError(f"epoch {epoch_number} cannot have release {release}")
        if release == "held" and epoch_number == 0:
            raise ValueError("the power-on reset has no traffic to hold across it")
        end = epoch.get("end", {"kind": "none"})
        if end["kind"] not in ENDS:
            raise ValueError(f"unknown epoch end {end['kind']}")
        if end["kind"] != "none" and epoch_number == len(epochs) - 1:
            raise ValueError("the last epoch must run to its end")
        epoch_writes = []
        epoch_vectors = []
        chan_start = len(chan_lines)
        vec_start = len(vec_lines)

        for job in epoch["jobs"]:
            cfg = dict(job["cfg"])
            cfg.setdefault("llr_shift", 0)
            cfg.setdefault("llr_clip", 127)
            check_cfg(cfg)
            if job.get("channel", "rayleigh") not in CHANNELS:
                raise ValueError(f"unknown channel {job['channel']}")
            nt, nr = cfg["nt"], cfg["nr"]
            cfg_index = job.get("cfg_index", 0)
            word = cfg_word(cfg)
            if release and (cfg_index == RELEASE_ENTRY or job.get("sync")):
                raise ValueError(f"a job at a release can use neither entry {RELEASE_ENTRY} "
                                 f"nor sync")
            if apb.get(cfg_index, word) != word:
                raise ValueError(f"configuration entry {cfg_index} used with two values")
            if cfg_index not in apb:
                # after a reset the table holds its reset values and nothing is written
                if previous_end == "reset":
                    if word != RESET_WORD:
                        raise ValueError("after a reset a job can only use a reset entry")
                else:
                    epoch_writes.append((cfg_index, word))
                apb[cfg_index] = word
            elif previous_end == "reset" and word != RESET_WORD:
                raise ValueError("after a reset a job can only use a reset entry")
            junk = job.get("junk", False)
            if job.get("sync_parity", -1) not in (-1, 0, 1) or (
                    "sync_parity" in job and not job.get("sync")):
                raise ValueError("sync_parity is 0 or 1 and needs sync")

            # subcarriers and their channel store entries
            subcarriers = job.get("subcarriers", 16)
            if isinstance(subcarriers, int):
                subcarriers = [int(v) for v in rng.choice(store_depth, subcarriers, replace=False)]
            if max(subcarriers) >= store_depth:
                raise ValueError(f"subcarrier beyond the store depth of {store_depth}")
            nv = noise_variance(job, nt)
            rows, store, channels = channel_rows(rng, job, cfg, cfg_index, subcarriers, nv, junk)
            chan_lines.extend(rows)

            # vectors
            count = job["vectors"]
            unloaded = set(int(v) for v in rng.choice(count, job.get("unloaded", 0),
                                                      replace=False))
            free = sorted(set(range(store_depth)) - set(subcarriers))
            spare = job.get("spare", 0)
            targets = sorted(set(subcarriers) - set(subcarriers[len(subcarriers) - spare:]))
            explicit_y = job.get("y")
            p, ii, latency, _ = model.figures(nt, cfg["modulation"], cfg["k"], num_cores)
            events = set()
            clip_lanes = 0
            for number in range(count):
                if number in unloaded:
                    subcarrier = free[int(rng.integers(0, len(free)))]
                    h = make_channel(rng, {}, nt, nr)
                elif job.get("vector_order") == "cycle":
                    subcarrier = targets[number % len(targets)]
                    h = channels[subcarrier]
                else:
                    subcarrier = targets[int(rng.integers(0, len(targets)))]
                    h = channels[subcarrier]
                y, sent = make_vector(rng, h, nv, cfg)
                if explicit_y:
                    y = [tuple(int(v) for v in value) for value in
                         explicit_y[number % len(explicit_y)]]
                    sent = None
                is_loaded = subcarrier in store
                data = pack_elements(y)
                if junk:
                    data |= random_bits(rng, 128 - 24 * nr) << (24 * nr)
                last = int(number == count - 1)
                vec_lines.append(f"{data:032x} {subcarrier:03x} {last}")

                llr, error = model.detect_vector(store.get(subcarrier), is_loaded, y, cfg)
                if is_loaded and job.get("expect"):
                    found = vector_events(store[subcarrier], y, cfg)
                    events |= found
                    if "clip" in found:
                        clip_lanes += sum(abs(value) == cfg["llr_clip"] for value in llr)
                beat = 0
                for lane, value in enumerate(llr):
                    beat |= (value & 0xFF) << (8 * lane)
                llr_lines.append(f"{beat:064x} {error << 10 | subcarrier:03x} {last} {latency}")

                vectors_meta.append({"job": len(jobs_meta), "subcarrier": subcarrier,
                                     "loaded": is_loaded, "cfg_index": cfg_index,
                                     "sent": sent, "p": p, "ii": ii, "l": latency})
                epoch_vectors.append({"cfg": cfg, "job": len(jobs_meta),
                                      "sync": job.get("sync", False) and number == 0,
                                      "parity": job.get("sync_parity", -1)})

            # the case must really reach the corner it was written for
            missing = set(job.get("expect", [])) - events
            if set(job.get("expect", [])) - set(EVENTS):
                raise ValueError(f"unknown expected event in {job['expect']}")
            if missing:
                raise ValueError(f"job {len(jobs_meta)} never reaches {sorted(missing)}")
            if "clip" in job.get("expect", []) and clip_lanes == 0:
                raise ValueError(f"job {len(jobs_meta)} has no LLR at the clip value")

            jobs_meta.append({"cfg_index": cfg_index, "cfg": cfg, "nv": nv,
                              "subcarriers": subcarriers, "matrices": len(subcarriers),
                              "vectors": count, "p": p, "ii": ii, "l": latency,
                              "epoch": epoch_number, "sync": job.get("sync", False),
                              "sync_parity": job.get("sync_parity", -1),
                              "events": sorted(events)})

        reached = add_acceptance(epoch_vectors,
                                 vectors_meta[len(vectors_meta) - len(epoch_vectors):], num_cores)
        missing = set(epoch.get("expect_held", [])) - reached
        if missing:
            raise ValueError(f"epoch {epoch_number} never holds a vector on condition "
                             f"{sorted(missing)} alone")
        for index, word in epoch_writes:
            apb_lines.append(f"W {CFG_BASE + 16 * index:03x} {word:08x}")
        epochs_meta.append({"jobs": len(epoch["jobs"]),
                            "channel_beats": len(chan_lines) - chan_start,
                            "vector_beats": len(vec_lines) - vec_start,
                            "apb_writes": len(epoch_writes), "end": end["kind"],
                            "take": end.get("take", 0), "release": release or "none"})
        previous_end = end["kind"]

    # refused writes go last, to entries that no job uses
    for index, word in case.get("refused_writes", []):
        if index in apb:
            raise ValueError(f"refused write to entry {index}, which a job uses")
        apb_lines.append(f"W {CFG_BASE + 16 * index:03x} {word:08x}")
    epochs_meta[0]["apb_writes"] += len(case.get("refused_writes", []))
    if case.get("refused_writes") and (len(epochs) > 1 or epochs[0].get("release")):
        raise ValueError("refused writes are supported with one epoch and no release only")

    # figures of every configuration in use and of the reset entry, so that the testbench takes
    # the latency from the model
    words = {RESET_WORD} | {cfg_word(job["cfg"]) for job in jobs_meta}
    if any(epoch["release"] != "none" for epoch in epochs_meta):
        words.add(RELEASE_WORD)
    table = []
    for word in sorted(words):
        p, ii, latency, _ = model.figures(word & 7, word >> 8 & 3, word >> 12 & 15, num_cores)
        table.append({"word": word, "p": p, "ii": ii, "l": latency})

    meta = {
        "num_cores": num_cores,
        "store_depth": store_depth,
        "figures": table,
        "jobs": jobs_meta,
        "epochs": epochs_meta,
        "channel_beats": len(chan_lines),
        "vector_beats": len(vec_lines),
        "llr_beats": len(llr_lines),
        "apb_writes": len(apb_lines),
        "release_entry": RELEASE_ENTRY,
        "release_word": RELEASE_WORD,
        "vectors": vectors_meta,
    }

    (out / "apb.txt").write_text("".join(line + "\n" for line in apb_lines))
    (out / "chan.txt").write_text("".join(line + "\n" for line in chan_lines))
    (out / "vec.txt").write_text("".join(line + "\n" for line in vec_lines))
    (out / "llr.txt").write_text("".join(line + "\n" for line in llr_lines))
    (out / "meta.json").write_text(json.dumps(meta, indent=1) + "\n")
    return meta


def add_acceptance(vectors, metas, num_cores):
    """Expected acceptance cycles of the vectors that follow a synchronised job.

    A synchronised job starts when nothing is in flight and its bank and that of the next job
    are READY, so the acceptances of the two jobs follow from the acceptance rule alone. A third
    job waits for a bank that the first one frees, so it is not covered. The cycles are given
    relative to the segment's first acceptance, for an even ("accept0") and
    an odd ("accept1") first acceptance, because the slot parity counts from reset.

    Returns the conditions that alone hold a vector back in some segment whatever its parity, or
    in the parity that the segment's first job asks for.
    """
    starts = [number for number, vector in enumerate(vectors) if vector["sync"]]
    held = {}
    for meta in metas:
        meta["segment"] = -1
        meta["accept0"] = -1
        meta["accept1"] = -1
    if not starts:
        return set()
    largest = max(model.figures(v["cfg"]["nt"], v["cfg"]["modulation"], v["cfg"]["k"],
                                num_cores)[2] for v in vectors)
    for parity in (0, 1):
        items = [{"cfg": vector["cfg"]} for vector in vectors]
        done = []
        for segment, start in enumerate(starts):
            stop = starts[segment + 1] if segment + 1 < len(starts) else len(items)
            jobs = [vector["job"] for vector in vectors]
            covered = [number for number in range(start, stop) if jobs[number] <= jobs[start] + 1]
            stop = covered[-1] + 1

            # everything before has drained long ago
            present = max([d["due"] for d in done], default=0) + 4 * largest
            present += (present - parity) & 1
            items[start]["present"] = present
            for number in range(len(done), start):
                items[number]["present"] = None
            done = model.schedule(items[:stop], num_cores)
            first = done[start]["accept"]
            if first != present:
                raise ValueError("a synchronised job does not start on presentation")
            for number in range(start, stop):
                metas[number]["segment"] = segment
                metas[number][f"accept{parity}"] = done[number]["accept"] - first
                held.setdefault((segment, parity), set()).update(done[number]["held"])
    reached = set()
    for segment, start in enumerate(starts):
        parities = (0, 1) if vectors[start]["parity"] < 0 else (vectors[start]["parity"],)
        reached |= set.intersection(*(held[(segment, parity)] for parity in parities))
    return reached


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

#!/usr/bin/env python3
"""Writes vector jobs, store entries and the model's schedule for the dispatcher testbench."""

import pathlib
import random
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "model"))
import lsd_model as model  # noqa: E402

STORE_DEPTH = 64
UNLOADED = STORE_DEPTH - 1
FLUSH_CYCLES = 3


def cfg(nt, modulation, k, rng):
    return {"nt": nt, "nr": rng.randint(nt, 4), "modulation": modulation, "k": k,
            "llr_shift": rng.randint(0, 15), "llr_clip": rng.randint(0, 127)}


def random_entry(rng):
    return {
        "qh": [[(rng.randint(-8192, 8191), rng.randint(-8192, 8191)) for _ in range(4)]
               for _ in range(4)],
        "r": [rng.randint(-32768, 32767) for _ in range(16)],
        "perm": [rng.randint(0, 3) for _ in range(4)],
        "inv_nv": rng.randint(0, 0xFFFF),
        "beta": rng.randint(0, 0xFFFFFF),
    }


def jobs_of_segment(rng, first):
    """Jobs as (configuration, vector count, gap before the first vector, bank delay)."""
    jobs = []
    if first:
        # Configuration changes that bind the rules beyond II
        jobs.append((cfg(4, 3, 10, rng), 40, 0, 0))
        jobs.append((cfg(1, 0, 4, rng), 24, 0, 0))
        jobs.append((cfg(2, 2, 8, rng), 24, 0, 0))
        jobs.append((cfg(4, 0, 12, rng), 24, 0, 0))
        # One-vector jobs at II = 1
        for _ in range(24):
            jobs.append((cfg(1, 0, 4, rng), 1, 0, 0))
        for index in range(24):
            modulation, k = [(0, 4), (1, 8), (2, 8), (3, 8), (1, 4)][index % 5]
            jobs.append((cfg(1, modulation, k, rng), 1, 0, 0))
        # Sequences where the slot rule (condition 2) binds with eight cores
        for nt, modulation, k, count in ((3, 2, 5, 8), (1, 0, 8, 17), (3, 3, 12, 3),
                                         (3, 2, 10, 17), (1, 3, 8, 1), (4, 0, 12, 1),
                                         (4, 2, 4, 25), (1, 1, 5, 1)):
            jobs.append((cfg(nt, modulation, k, rng), count, 0, 0))
    for _ in range(30 if first else 12):
        nt = rng.randint(1, 4)
        count = rng.choice([1, 2, 3, 8, 17, 25])
        gap = rng.choice([0, 0, 0, 1, 5, 30])
        delay = rng.choice([0, 0, 0, 0, 4, 40])
        jobs.append((cfg(nt, rng.randint(0, 3), rng.randint(4, 12), rng), count, gap, delay))
    return jobs


def vectors_of_segment(rng, jobs, start):
    """Vectors with resolved present and bank-ready times, and their model schedule."""
    vectors = []
    done = []
    for job, (config, count, gap, delay) in enumerate(jobs):
        bank_ready = None
        for index in range(count):
            previous = done[-1]["accept"] + 1 if done else start
            present = previous + (gap if index == 0 else 0)
            if index > 0 and rng.random() < 0.1:
                present += rng.randint(1, 12)
            if index == 0:
                bank_ready = previous + delay
            sub = UNLOADED if rng.random() < 0.05 else rng.randint(0, STORE_DEPTH - 2)
            vector = {
                "cfg": config, "present": present, "bank_ready": bank_ready, "job": job,
                "subcarrier": sub, "last": int(index == count - 1),
                "y": [(rng.randint(-2048, 2047), rng.randint(-2048, 2047)) for _ in range(4)],
            }
            vectors.append(vector)
            done = model.schedule(vectors, NUM_CORES)
    return vectors, done


def schedule_without(vectors, skipped):
    """The model's acceptance rule with some conditions left out, to see which ones bind."""
    done = []
    for number, vector in enumerate(vectors):
        config = vector["cfg"]
        nt = config["nt"]
        p, ii, latency, s1 = model.figures(nt, config["modulation"], config["k"], NUM_CORES)
        slot = (number // NUM_CORES) % 2
        a = max(vector["present"], vector["bank_ready"])
        previous = done[-1] if done else None
        same_slot = done[number - 2 * NUM_CORES] if number >= 2 * NUM_CORES else None
        before_slot = done[number - 4 * NUM_CORES] if number >= 4 * NUM_CORES else None
        same_core = done[number - NUM_CORES] if number >= NUM_CORES else None
        if previous and 1 not in skipped:
            a = max(a, previous["accept"] + previous["ii"])
        if previous and 5 not in skipped:
            a = max(a, previous["due"] + nt - latency)
        while True:
            t = a + nt + 6
            s = t + 12 + ((t + 12 + slot) & 1)
            if 2 not in skipped and same_slot and s < same_slot["end"]:
                a += 1
            elif 3 not in skipped and before_slot and t < before_slot["end"]:
                a += 1
            elif 4 not in skipped and same_core and t < same_core["t"] + (same_core["s1"] + 1) // 2:
                a += 1
            else:
                break
        done.append({"accept": a, "due": a + latency, "t": t, "end": s + 2 * p, "ii": ii,
                     "s1": s1})
    return [item["accept"] for item in done]


def binding_conditions(vectors, done):
    accepts = [item["accept"] for item in done]
    if schedule_without(vectors, set()) != accepts:
        raise SystemExit("the coverage copy of the acceptance rule differs from the model")
    return {c for c in (1, 2, 3, 4, 5) if schedule_without(vectors, {c}) != accepts}


def pack(values, width):
    word = 0
    for index, item in enumerate(values):
        word |= (item & ((1 << width) - 1)) << (width * index)
    return word


def main():
    global NUM_CORES
    out_dir = pathlib.Path(sys.argv[1])
    rng = random.Random(int(sys.argv[2]))
    NUM_CORES = int(sys.argv[3])
    out_dir.mkdir(parents=True, exist_ok=True)

    # Store contents, one entry per subcarrier and bank, the last subcarrier left unloaded
    entries = [[random_entry(rng) for _ in range(STORE_DEPTH)] for _ in range(2)]
    lines = []
    for bank in range(2):
        for sub in range(STORE_DEPTH - 1):
            lines.append(f"{bank:x} {sub:x} {model.pack_entry(entries[bank][sub]):0188x}")
    (out_dir / "entries.txt").write_text("\n".join(lines) + "\n")

    # Two segments with a flush between them, the flush while the first still drains
    first_vectors, first_done = vectors_of_segment(rng, jobs_of_segment(rng, True), 0)
    flush_at = first_done[-1]["accept"] + 10
    second_vectors, second_done = vectors_of_segment(
        rng, jobs_of_segment(rng, False), flush_at + FLUSH_CYCLES + 2)

    lines = []
    for segment, (vectors, done) in enumerate(((first_vectors, first_done),
                                               (second_vectors, second_done))):
        for vector, timing in zip(vectors, done):
            config = vector["cfg"]
            bank = vector["job"] % 2
            sub = vector["subcarrier"]
            loaded = sub != UNLOADED
            entry = entries[bank][sub]
            z_real = model.rotate(entry, vector["y"], config["nt"], config["nr"]) if loaded \
                else [0] * 8
            y_word = pack([(im & 0xFFF) << 12 | (re & 0xFFF) for re, im in vector["y"]], 24)
            collect = timing["t"] + 18 + 2 * timing["p"]
            # The context of an unloaded subcarrier is not checked, its entry is not defined
            lines.append(" ".join(f"{value:x}" for value in (
                segment, vector["job"], config["nt"], config["nr"], config["modulation"],
                config["k"], config["llr_shift"], config["llr_clip"], sub, vector["last"],
                vector["present"], vector["bank_ready"], timing["accept"], timing["t"],
                timing["s"], collect, timing["p"], timing["core"], timing["slot"],
                int(loaded))) + f" {y_word:024x} {pack(z_real, 17):034x}")
    (out_dir / "vectors.txt").write_text("\n".join(lines) + "\n")
    (out_dir / "flush.txt").write_text(f"{flush_at:x} {FLUSH_CYCLES:x}\n")

    # Occupancy of the collection queue in this run, for the report
    peak = 0
    for done in (first_done, second_done):
        events = []
        for timing in done:
            events.append((timing["accept"] + 4, 1))
            events.append((timing["t"] + 18 + 2 * timing["p"] + 1, -1))
        level = 0
        for _, step in sorted(events):
            level += step
            peak = max(peak, level)
    binding = binding_conditions(first_vectors, first_done) | \
        binding_conditions(second_vectors, second_done)
    print(f"{len(first_vectors) + len(second_vectors)} vectors, flush at {flush_at}, "
          f"collection queue peak {peak}, binding conditions {sorted(binding)}")
    # Condition 4 follows from condition 1 with one or eight cores, so it never binds here
    needed = {1, 2, 5} | ({3} if NUM_CORES == 1 else set())
    if not needed <= binding:
        raise SystemExit(f"conditions {sorted(needed - binding)} never bind in this run")


if __name__ == "__main__":
    main()

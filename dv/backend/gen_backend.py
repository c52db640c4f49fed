#!/usr/bin/env python3
"""Writes candidate lists for the back-end testbench and the beats the model expects."""

import argparse
import pathlib
import random
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
import lsd_model  # noqa: E402

MAX_K = 12
PED_LIMIT = 1 << 37
BETA_MAX = (1 << 24) - 1
INV_NV_MAX = (1 << 16) - 1


def pick_inv_nv(rng):
    choice = rng.random()
    if choice < 0.1:
        return 0
    if choice < 0.2:
        return INV_NV_MAX
    if choice < 0.5:
        return rng.randrange(1, 64)
    return rng.randrange(INV_NV_MAX + 1)


def pick_beta(rng):
    choice = rng.random()
    if choice < 0.1:
        return 0
    if choice < 0.2:
        return BETA_MAX
    if choice < 0.6:
        return rng.randrange(1, 1 << 16)
    return rng.randrange(BETA_MAX + 1)


def pick_ped(rng, scale):
    return rng.randrange(1 << scale)


def make_list(rng, nt, modulation, count):
    """Distinct labels of 2 Nt levels, sorted by (PED, label) like a finished search list."""
    m = lsd_model.points(modulation)
    depth = 2 * nt
    fixed = {}
    # Hold some levels at one index (or one half of the points) so that lanes share a bit
    if rng.random() < 0.3:
        for level in rng.sample(range(1, depth + 1), rng.randint(1, depth)):
            if rng.random() < 0.5:
                fixed[level] = [rng.randrange(m)]
            else:
                # points whose leading Gray bit is one value
                half = rng.randrange(2)
                fixed[level] = [x for x in range(m) if (x >= m // 2) == bool(half)]
    space = 1
    for level in range(1, depth + 1):
        space *= len(fixed.get(level, range(m)))
    count = min(count, space)

    labels = set()
    while len(labels) < count:
        label = 0
        for level in range(1, depth + 1):
            choices = fixed.get(level)
            x = rng.choice(choices) if choices else rng.randrange(m)
            label |= x << lsd_model.label_shift(level)
        labels.add(label)

    scale = rng.choice((4, 12, 20, 28, 34, 37))
    peds = [pick_ped(rng, scale) for _ in range(count)]
    if count > 1 and rng.random() < 0.3:
        # equal PEDs, and with it equal corrected metrics for equal symbol energies
        for i in rng.sample(range(count), rng.randint(2, count)):
            peds[i] = peds[0]
    if rng.random() < 0.05:
        peds[0] = PED_LIMIT - 1
    entries = sorted(zip(peds, labels))
    return [(ped, label, 0) for ped, label in entries], bool(fixed)


def make_rounding_vector(rng, vector):
    """Two candidates apart in one lane whose scaled difference sits at or next to a rounding half.

    With beta = 0 the metrics are the PEDs, and with inv_nv = 2^j the product is D * 2^j, so
    D = (2k + 1) * 2^(23 + shift - j) + delta lands on the half of rnd(., 24 + shift).
    """
    nt = vector["nt"]
    m = lsd_model.points(vector["modulation"])
    shift = vector["llr_shift"]
    j = rng.randrange(max(0, shift - 11), 16)
    exponent = 23 + shift - j
    odd = 2 * rng.randrange(1 << min(7, 35 - exponent)) + 1
    diff = (odd << exponent) + rng.choice((-1, 0, 0, 1))
    base = rng.randrange(PED_LIMIT - diff)
    first = 0
    for level in range(1, 2 * nt + 1):
        first |= rng.randrange(m) << lsd_model.label_shift(level)
    level = rng.randint(1, 2 * nt)
    x = lsd_model.label_index(first, level)
    position = lsd_model.label_shift(level)
    other = first ^ (x << position) ^ (((x + 1) % m) << position)
    vector.update(beta=0, inv_nv=1 << j, error=0, count=2, shared=False, rounding=True)
    vector["final"] = sorted([(base, first, 0), (base + diff, other, 0)])
    vector["junk"] = [(rng.randrange(1 << 38), rng.randrange(1 << 32)) for _ in range(MAX_K - 2)]
    return vector


def make_small_difference_vector(rng, vector):
    """Two candidates whose scaled difference rounds to zero, or whose metrics are equal.

    With beta = 0 the metrics are the PEDs, and rnd(D * inv_nv, 24 + shift) is zero for
    -2^(23 + shift) <= D * inv_nv < 2^(23 + shift). The lanes where the labels differ then see
    +D or -D, depending on which candidate holds the 1.
    """
    nt = vector["nt"]
    m = lsd_model.points(vector["modulation"])
    shift = vector["llr_shift"]
    inv_nv = rng.choice((1, rng.randrange(1, INV_NV_MAX + 1), INV_NV_MAX))
    limit = min((1 << (23 + shift)) // inv_nv, PED_LIMIT - 1)
    diff = 0 if rng.random() < 0.3 else rng.choice((1, limit, rng.randint(1, limit)))
    base = rng.randrange(PED_LIMIT - diff)
    labels = set()
    while len(labels) < 2:
        label = 0
        for level in range(1, 2 * nt + 1):
            label |= rng.randrange(m) << lsd_model.label_shift(level)
        labels.add(label)
    first, other = rng.sample(sorted(labels), 2)
    vector.update(beta=0, inv_nv=inv_nv, error=0, count=2, shared=False, rounding=False)
    vector["final"] = sorted([(base, first, 0), (base + diff, other, 0)])
    vector["junk"] = [(rng.randrange(1 << 38), rng.randrange(1 << 32)) for _ in range(MAX_K - 2)]
    return vector


def make_vector(rng, gaps):
    nt = rng.randint(1, 4)
    modulation = rng.randrange(4)
    count = rng.randint(1, MAX_K)
    error = rng.random() < 0.06
    perm = list(range(nt))
    rng.shuffle(perm)
    perm += [0] * (4 - nt)
    final, shared = make_list(rng, nt, modulation, count)
    # entries beyond the count hold whatever an earlier list left there
    junk = [(rng.randrange(1 << 38), rng.randrange(1 << 32)) for _ in range(MAX_K - len(final))]
    return {
        "gap": (0 if rng.random() < 0.5 else rng.randint(1, 12)) if gaps else 0,
        "nt": nt,
        "modulation": modulation,
        "count": len(final),
        "error": int(error),
        "last": int(rng.random() < 0.1),
        "subcarrier": rng.randrange(1 << 10),
        "llr_clip": rng.choice((0, 127, rng.randrange(128))),
        "llr_shift": rng.randrange(16),
        "inv_nv": pick_inv_nv(rng),
        "beta": pick_beta(rng),
        "perm": perm,
        "final": final,
        "junk": junk,
        "shared": shared,
        "rounding": False,
    }


def expected(vector):
    if vector["error"]:
        return [0] * 32
    entry = {"perm": vector["perm"], "inv_nv": vector["inv_nv"], "beta": vector["beta"]}
    return lsd_model.llrs(vector["final"], entry, vector["nt"], vector["modulation"],
                          vector["llr_shift"], vector["llr_clip"])


def lane_differences(vector):
    """M1 - M0 by lane number, for the lanes that have candidates with both bit values."""
    m = lsd_model.points(vector["modulation"])
    width = lsd_model.bits_per_dim(vector["modulation"])
    best = {}
    for ped, label, _ in vector["final"]:
        index = lsd_model.candidate_points(label, vector["nt"])
        metric = ped - vector["beta"] * sum(lsd_model.symbol(x, m) ** 2 for x in index)
        for u, x in enumerate(index):
            gray = x ^ (x >> 1)
            for q in range(width):
                lane = 8 * vector["perm"][u // 2] + q + (width if u % 2 else 0)
                bit = (gray >> (width - 1 - q)) & 1
                if (lane, bit) not in best or metric < best[(lane, bit)]:
                    best[(lane, bit)] = metric
    lanes = {lane for lane, _ in best}
    return {lane: best[(lane, 1)] - best[(lane, 0)] for lane in lanes
            if (lane, 0) in best and (lane, 1) in best}


def small_differences(vector):
    """Kinds of lane whose LLR comes from a difference that rounds to zero."""
    kinds = set()
    if vector["error"]:
        return kinds
    for diff in lane_differences(vector).values():
        if lsd_model.rnd(diff * vector["inv_nv"], 24 + vector["llr_shift"]) == 0:
            kinds.add(("round_zero", (diff > 0) - (diff < 0)))
    return kinds


def check_coverage(vectors):
    """Fails the run when the random draw missed a case that the test is meant to hold."""
    seen = set()
    for vector in vectors:
        seen.add(("config", vector["nt"], vector["modulation"]))
        seen.add(("count", vector["count"]))
        seen.add(("llr_shift", vector["llr_shift"]))
        for name, value in (("inv_nv", 0), ("inv_nv", INV_NV_MAX), ("beta", 0), ("beta", BETA_MAX),
                            ("llr_clip", 0), ("llr_clip", 127)):
            if vector[name] == value:
                seen.add((name, value))
        for flag in ("error", "last", "shared", "rounding"):
            if vector[flag]:
                seen.add((flag,))
        seen |= small_differences(vector)
    wanted = {("config", nt, modulation) for nt in range(1, 5) for modulation in range(4)}
    wanted |= {("count", count) for count in range(1, MAX_K + 1)}
    wanted |= {("llr_shift", shift) for shift in range(16)}
    wanted |= {("inv_nv", 0), ("inv_nv", INV_NV_MAX), ("beta", 0), ("beta", BETA_MAX),
               ("llr_clip", 0), ("llr_clip", 127)}
    wanted |= {("error",), ("last",), ("shared",), ("rounding",)}
    wanted |= {("round_zero", sign) for sign in (-1, 0, 1)}
    missing = sorted(wanted - seen, key=str)
    if missing:
        raise SystemExit(f"stimulus misses {missing}")
    print(f"{len(vectors)} vectors cover all {len(wanted)} required cases")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--gaps", action="store_true", help="random idle cycles between lists")
    parser.add_argument("--stim", required=True)
    parser.add_argument("--expect", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    vectors = []
    for _ in range(args.count):
        vector = make_vector(rng, args.gaps)
        choice = rng.random()
        if choice < 0.1:
            vector = make_rounding_vector(rng, vector)
        elif choice < 0.15:
            vector = make_small_difference_vector(rng, vector)
        vectors.append(vector)
    check_coverage(vectors)

    with open(args.stim, "w") as stim, open(args.expect, "w") as expect:
        for vector in vectors:
            fields = [vector[name] for name in ("gap", "nt", "modulation", "count", "error", "last",
                                                "subcarrier", "llr_clip", "llr_shift", "inv_nv",
                                                "beta")]
            fields += vector["perm"]
            for ped, label, _ in vector["final"]:
                fields += [ped, label]
            for ped, label in vector["junk"]:
                fields += [ped, label]
            stim.write(" ".join(f"{value:x}" for value in fields) + "\n")

            llr = 0
            for lane, value in enumerate(expected(vector)):
                if not -127 <= value <= 127:
                    raise SystemExit(f"model LLR {value} out of range")
                llr |= (value & 0xFF) << (8 * lane)
            user = (vector["error"] << 10) | vector["subcarrier"]
            expect.write(f"{llr:064x} {user:x} {vector['last']:x}\n")


if __name__ == "__main__":
    main()

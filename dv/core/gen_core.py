#!/usr/bin/env python3
"""Writes search core stimulus with the final lists expected by the bit-true model."""

import argparse
import pathlib
import random
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
import lsd_model as model  # noqa: E402

OFF_DIAGONAL = ((0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3))
R_LIMIT = (1 << 15) - 1
Z_LIMIT = (1 << 16) - 1
UNIT = 1 << 11

# Configurations every run must contain: (nt, modulation, k)
REQUIRED = ((4, 3, 10), (4, 2, 12), (3, 1, 4), (1, 0, 4), (2, 3, 7), (2, 1, 8))


def clamp(value, limit):
    return max(-limit - 1, min(limit, value))


def random_r(rng, nt, modulation, junk):
    """Stored R' from a random upper triangular R in a realistic range."""
    step = model.A_Q[modulation] / 65536
    r = [0] * 16
    for k in range(4):
        if k < nt:
            diagonal = rng.uniform(0.2, 6.0) if rng.random() < 0.9 else rng.uniform(6.0, 22.0)
            r[k] = clamp(round(diagonal * step * UNIT), R_LIMIT)
        elif junk:
            r[k] = rng.randint(0, R_LIMIT)
    for index, (k, j) in enumerate(OFF_DIAGONAL):
        for part in range(2):
            if j < nt:
                value = rng.gauss(0.0, 2.0) * step * UNIT
                r[4 + 2 * index + part] = clamp(round(value), R_LIMIT)
            elif junk:
                r[4 + 2 * index + part] = rng.randint(-R_LIMIT - 1, R_LIMIT)
    used = [index for index, (k, j) in enumerate(OFF_DIAGONAL) if j < nt]
    if used and junk and rng.random() < 0.1:
        # The most negative imaginary part, whose negation in Rr saturates
        r[5 + 2 * rng.choice(used)] = -R_LIMIT - 1
    return r


def received(rng, rr, nt, modulation, noise):
    """z = Rr s + noise for a random transmitted point, in units of 2^-11."""
    m = model.points(modulation)
    s = [model.symbol(rng.randrange(m), m) for _ in range(2 * nt)]
    z = []
    for u in range(2 * nt):
        value = sum(rr[u][v] * s[v] for v in range(u, 2 * nt))
        value += round(rng.gauss(0.0, noise) * UNIT)
        z.append(clamp(value, Z_LIMIT))
    return z


def random_vector(rng, nt, modulation, k, junk=False):
    r = random_r(rng, nt, modulation, junk)
    rr = model.real_r({"r": r}, nt)
    if rng.random() < 0.15:
        z = [rng.randint(-Z_LIMIT - 1, Z_LIMIT) for _ in range(2 * nt)]
    else:
        z = received(rng, rr, nt, modulation, rng.choice((0.05, 0.3, 1.0)))
    return {"nt": nt, "modulation": modulation, "k": k, "r": r, "z": z}


def tie_vector(rng, nt, modulation, k, kind):
    """Diagonal R', so b = z at every level and the chosen ties are exact."""
    m = model.points(modulation)
    r = [0] * 16
    z = []
    for u in range(2 * nt):
        rho = rng.randint(1, min(R_LIMIT, 40000 // (m - 1)))
        if kind == "zero_diagonal":
            rho = 0
        if kind == "mixed" and rng.random() < 0.3:
            rho = 0
        r[u // 2] = rho if u % 2 == 0 else r[u // 2]
        rho = r[u // 2]
        if rho == 0:
            value = rng.choice((1, -1, 5000, -5000, 0))
        elif kind == "midpoint" or (kind == "mixed" and rng.random() < 0.5):
            value = rho * rng.randrange(-(m - 2), m - 1, 2)
        else:
            value = rho * model.symbol(rng.randrange(m), m)
        z.append(clamp(value, Z_LIMIT))
    return {"nt": nt, "modulation": modulation, "k": k, "r": r, "z": z}


def suite_vectors(suite, rng, count):
    vectors = []
    if suite == "required":
        for index in range(count):
            nt, modulation, k = REQUIRED[index % len(REQUIRED)]
            vectors.append(random_vector(rng, nt, modulation, k))
    elif suite == "random":
        for _ in range(count):
            vectors.append(random_vector(rng, rng.randint(1, 4), rng.randint(0, 3),
                                         rng.randint(4, 12), junk=True))
    elif suite == "sweep":
        configs = [(nt, modulation, k) for nt in range(1, 5) for modulation in range(4)
                   for k in range(4, 13)]
        rng.shuffle(configs)
        for nt, modulation, k in configs:
            vectors.append(random_vector(rng, nt, modulation, k, junk=True))
    elif suite == "ties":
        kinds = ("zero_diagonal", "midpoint", "point", "mixed")
        for index in range(count):
            nt, modulation, k = REQUIRED[index % len(REQUIRED)]
            if index >= len(REQUIRED) * 2:
                nt, modulation, k = rng.randint(1, 4), rng.randint(0, 3), rng.randint(4, 12)
            vectors.append(tie_vector(rng, nt, modulation, k, kinds[index % len(kinds)]))
    else:
        raise ValueError(f"unknown suite {suite}")
    return vectors


def write(vectors, path):
    lines = []
    for index, vector in enumerate(vectors):
        nt, modulation, k = vector["nt"], vector["modulation"], vector["k"]
        rr = model.real_r({"r": vector["r"]}, nt)
        final = model.search(vector["z"], rr, nt, modulation, k)
        p = model.figures(nt, modulation, k)[0]
        z = vector["z"] + [0] * (8 - len(vector["z"]))
        fields = [index % 2, nt, modulation, k, p, len(final)]
        fields += [value & 0xFFFF for value in vector["r"]]
        fields += z
        for ped, label, _ in final:
            fields += [ped, label]
        lines.append(" ".join(str(value) for value in fields))
    pathlib.Path(path).write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--suite", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=24)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    write(suite_vectors(args.suite, rng, args.count), args.out)


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Writes root enumerator stimulus and the expected root lists from the bit-true model."""
import argparse
import pathlib
import random
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
import lsd_model as model  # noqa: E402

Z_MIN, Z_MAX = -(1 << 16), (1 << 16) - 1
E_LIMIT = 1 << 17
RHO_MAX = (1 << 15) - 1


def legal(b, rho, m):
    return abs(b) + rho * (m - 1) < E_LIMIT and Z_MIN <= b <= Z_MAX


def rho_cap(m):
    return min(RHO_MAX, (E_LIMIT - 1) // (m - 1))


def cases_for(modulation, rng):
    """(b, rho) pairs: rho = 0, b on every midpoint and point, saturated and random b."""
    m = model.points(modulation)
    pairs = [(0, 0), (Z_MAX, 0), (Z_MIN, 0), (rng.randint(Z_MIN, Z_MAX), 0)]
    for rho in (1, 2048, rng.randint(1, rho_cap(m) // 2), rho_cap(m) // 2):
        for j in range(m - 1):
            pairs.append((rho * (2 * j + 2 - m), rho))
        for x in range(m):
            pairs.append((rho * model.symbol(x, m), rho))
        for b in (Z_MAX, Z_MIN, rho * m + 1, -rho * m - 1):
            pairs.append((b, rho))
    for _ in range(12):
        rho = rng.randint(0, rho_cap(m))
        pairs.append((rng.randint(Z_MIN, Z_MAX), rho))
    return [(b, rho) for b, rho in pairs if legal(b, rho, m)]


def root_list(b, z_next, rho, modulation, k):
    """Root list from the model's child order, cross-checked against a plain sort."""
    m = model.points(modulation)
    size = min(k, m)
    nodes = []
    for x in model.child_order(b, rho, m)[:size]:
        e = b - rho * model.symbol(x, m)
        nodes.append((min(e * e, model.PED_MAX), x << model.label_shift(1), z_next))
    every = sorted(((b - rho * model.symbol(x, m)) ** 2, x << model.label_shift(1))
                   for x in range(m))
    if [node[:2] for node in nodes] != every[:size]:
        sys.exit(f"child order and sort disagree for b={b} rho={rho} M={m}")
    return nodes


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("outdir", type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    args.outdir.mkdir(parents=True, exist_ok=True)

    starts = []
    for modulation in range(4):
        for k in range(4, 13):
            for b, rho in cases_for(modulation, rng):
                z_next = rng.randint(Z_MIN, Z_MAX)
                gap = 0 if rng.random() < 0.7 else rng.randint(1, 6)
                starts.append((modulation, k, b, z_next, rho, gap))
    rng.shuffle(starts)

    with open(args.outdir / "root_stimulus.txt", "w") as stimulus, \
            open(args.outdir / "root_expected.txt", "w") as expected:
        for modulation, k, b, z_next, rho, gap in starts:
            nodes = root_list(b, z_next, rho, modulation, k)
            stimulus.write(f"{modulation} {k} {b} {z_next} {rho} {gap} {len(nodes)}\n")
            for ped, label, b_next in nodes:
                expected.write(f"{ped} {label} {b_next}\n")
    print(f"{len(starts)} starts written to {args.outdir}")


if __name__ == "__main__":
    main()

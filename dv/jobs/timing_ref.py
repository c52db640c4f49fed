#!/usr/bin/env python3
"""P, II and L of every legal configuration from the interface document formulas."""
import argparse
import math

MODULATIONS = range(4)


def figures(nt, modulation, k, cores):
    points = 2 << modulation
    children = 2 if points == 2 else 4
    sizes = [min(k, points)]
    for _ in range(2, 2 * nt + 1):
        sizes.append(min(k, sizes[-1] * children))

    def early(size):
        first = int(size >= 1 + 2 * children)
        return first + int(size >= first + 1 + children)

    # sizes[l - 1] is S_l
    p = sizes[0] + sum(2 + sizes[l - 1] - early(sizes[l - 1]) for l in range(2, 2 * nt))
    ii = max(math.ceil(p / cores), nt, math.ceil((2 * p + 13) / (4 * cores)))
    return p, ii, 2 * p + 2 * nt + 34


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cores", type=int, default=8)
    parser.add_argument("output")
    args = parser.parse_args()

    # Worked example of the interface document
    assert figures(4, 3, 10, 8) == (70, 9, 182)

    with open(args.output, "w") as out:
        for nt in range(1, 5):
            for modulation in MODULATIONS:
                for k in range(4, 13):
                    p, ii, latency = figures(nt, modulation, k, args.cores)
                    out.write(f"{nt} {modulation} {k} {p} {ii} {latency}\n")


if __name__ == "__main__":
    main()

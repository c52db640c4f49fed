#!/usr/bin/env python3
"""Writes random rotation cases and the bit-true model's contexts for the rotation testbench."""

import pathlib
import random
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "model"))
import lsd_model as model  # noqa: E402

QH_MAX = (1 << 13) - 1
IQ_MAX = (1 << 11) - 1


def value(rng, limit, kind):
    if kind == "edge":
        return rng.choice([-limit - 1, -limit, -1, 0, 1, limit])
    if kind == "small":
        return rng.randint(-limit // 16, limit // 16)
    return rng.randint(-limit - 1, limit)


def random_case(rng, nt, nr):
    kind = rng.choice(["full", "full", "small", "edge"])
    qh = [[(value(rng, QH_MAX, kind), value(rng, QH_MAX, kind)) for _ in range(4)]
          for _ in range(4)]
    y = [(value(rng, IQ_MAX, kind), value(rng, IQ_MAX, kind)) for _ in range(4)]
    r = [rng.randint(-(1 << 15), (1 << 15) - 1) for _ in range(16)]
    return qh, r, y


def pack(values, width):
    word = 0
    for index, item in enumerate(values):
        word |= (item & ((1 << width) - 1)) << (width * index)
    return word


def main():
    out_dir = pathlib.Path(sys.argv[1])
    count = int(sys.argv[2])
    rng = random.Random(int(sys.argv[3]))
    out_dir.mkdir(parents=True, exist_ok=True)
    stimulus = []
    expected = []
    for _ in range(count):
        nt = rng.randint(1, 4)
        nr = rng.randint(nt, 4)
        modulation = rng.randint(0, 3)
        k = rng.randint(4, 12)
        qh, r, y = random_case(rng, nt, nr)
        entry = {"qh": qh, "r": r}
        z_real = model.rotate(entry, y, nt, nr)

        # Q^H element 4k + i is {im, re}, a sample is {im, re}
        qh_word = pack([(im & 0x3FFF) << 14 | (re & 0x3FFF) for row in qh for re, im in row], 28)
        y_word = pack([(im & 0xFFF) << 12 | (re & 0xFFF) for re, im in y], 24)
        r_word = pack(r, 16)
        z_word = pack(z_real, 17)
        stimulus.append(f"{nt:x} {nr:x} {modulation:x} {k:x} {qh_word:0112x} {r_word:064x} "
                        f"{y_word:024x}")
        expected.append(f"{z_word:034x}")
    (out_dir / "stimulus.txt").write_text("\n".join(stimulus) + "\n")
    (out_dir / "expected.txt").write_text("\n".join(expected) + "\n")


if __name__ == "__main__":
    main()

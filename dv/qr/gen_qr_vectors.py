#!/usr/bin/env python3
"""Stimulus and expected results of the QR unit testbenches, from the bit-true model."""

import argparse
import math
import pathlib
import random
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
import lsd_model as model  # noqa: E402

KIND_MATRIX = 0
KIND_MARKER = 1
KIND_FLUSH = 2

SUB_W = 10
NV_MAX = (1 << 16) - 1
IQ_MIN = -(1 << 11)
IQ_MAX = (1 << 11) - 1


# lsd_qr_in_t, most significant field first:
# marker, bank, subcarrier, modulation, nr, nt, nv, h[row][column] {im, re}
def pack_qr_in(item):
    word = 0
    for row in range(4):
        for column in range(4):
            re, im = item["h"][row][column]
            element = ((im & 0xFFF) << 12) | (re & 0xFFF)
            word |= element << (24 * (4 * row + column))
    offset = 384
    for value, width in ((item["nv"], 16), (item["nt"], 3), (item["nr"], 3),
                         (item["modulation"], 2), (item["subcarrier"], SUB_W),
                         (item["bank"], 1), (item["marker"], 1)):
        word |= (value & ((1 << width) - 1)) << offset
        offset += width
    return word


def random_iq(rng, limit):
    return (rng.randint(max(IQ_MIN, -limit), min(IQ_MAX, limit)),
            rng.randint(max(IQ_MIN, -limit), min(IQ_MAX, limit)))


def small_iq(rng, magnitude):
    """Complex entry with |h| <= magnitude (in real units) on the 8-bit fraction grid."""
    while True:
        re = rng.randint(-int(magnitude * 256), int(magnitude * 256))
        im = rng.randint(-int(magnitude * 256), int(magnitude * 256))
        if math.hypot(re, im) <= magnitude * 256:
            return re, im


def random_matrix(rng, kind):
    nt = rng.randint(1, 4)
    nr = rng.randint(nt, 4)
    if kind in ("power", "extreme") and rng.random() < 0.5:
        nr = 4
    modulation = rng.randint(0, 3)
    nv = rng.choice([0, 0, NV_MAX, NV_MAX, 1, 2, 64, 65, 1024, 16384,
                     rng.randint(0, NV_MAX), rng.randint(0, 4096), rng.randint(64, NV_MAX)])
    # Entries outside Nr x Nt carry noise, the unit must ignore them
    h = [[random_iq(rng, 2048) if rng.random() < 0.5 else (0, 0) for _ in range(4)]
         for _ in range(4)]
    for row in range(nr):
        for column in range(nt):
            if kind == "full":
                h[row][column] = random_iq(rng, 2048)
            elif kind == "disc":
                h[row][column] = small_iq(rng, 2.0)
            elif kind == "tiny":
                h[row][column] = random_iq(rng, 8)
            elif kind == "power":
                # Norms that are exact powers of two put R_kk exactly half way between outputs
                value = rng.choice([0, 256, -256, 512, -512, 1024, -1024])
                h[row][column] = (value, 0) if rng.random() < 0.5 else (0, value)
            elif kind == "grid":
                # Coarse values make many products land exactly half way between two outputs
                step = rng.choice([16, 32, 64, 256])
                h[row][column] = (step * rng.randint(-4, 4), step * rng.randint(-4, 4))
            else:
                h[row][column] = random_iq(rng, rng.choice([16, 256, 2048]))
    if kind == "extreme":
        # Full-scale columns saturate R' for QPSK
        value = rng.choice([(IQ_MIN, IQ_MIN), (IQ_MAX, IQ_MAX), (IQ_MIN, IQ_MAX), (IQ_MAX, IQ_MIN)])
        spoil = rng.random() < 0.5
        for row in range(nr):
            for column in range(nt):
                h[row][column] = value if not spoil or rng.random() < 0.8 else (IQ_MIN, 0)
    if kind == "twin" and nt >= 2:
        first, second = rng.sample(range(nt), 2)
        for row in range(nr):
            h[row][second] = h[row][first]
    if kind == "zero_column":
        for column in rng.sample(range(nt), rng.randint(1, nt)):
            for row in range(nr):
                h[row][column] = (0, 0)
    if kind in ("grid", "power"):
        nv = rng.choice([0, 0, 1 << 12, 1 << 14, 1 << 10, 1 << 15])
    if kind == "zero":
        for row in range(nr):
            for column in range(nt):
                h[row][column] = (0, 0)
    return {"nt": nt, "nr": nr, "modulation": modulation, "nv": nv, "h": h}


def expected_entry(item):
    nt, nr = item["nt"], item["nr"]
    h = [[item["h"][row][column] for column in range(nt)] for row in range(nr)]
    result = model.qr_fixed(h, item["nv"], item["modulation"], nt, nr)
    return model.pack_entry(result)


KINDS = ["full", "full", "mixed", "mixed", "disc", "tiny", "extreme", "twin", "twin",
         "zero_column", "zero", "grid", "grid", "grid", "power", "power", "extreme"]


def directed():
    """Matrices that reach exact corner values random ones rarely hit."""
    def matrix(nt, nr, modulation, nv, value, columns=None):
        h = [[(0, 0)] * 4 for _ in range(4)]
        for row in range(nr):
            for column in (columns if columns is not None else range(nt)):
                h[row][column] = value
        return {"nt": nt, "nr": nr, "modulation": modulation, "nv": nv, "h": h}
    return [
        # Full-scale columns, R' of QPSK saturates
        matrix(4, 4, 0, NV_MAX, (IQ_MIN, IQ_MIN)),
        matrix(2, 4, 0, 0, (IQ_MIN, IQ_MIN)),
        # Column norm 2^22 exactly: R_kk = rnd(n w, 11 + s) is a tie, seen in R' for 256-QAM
        matrix(1, 4, 3, 0, (1024, 0)),
        matrix(2, 4, 3, 0, (0, -1024), columns=[1]),
        # Zero channel with no noise and with full-scale noise
        matrix(4, 4, 1, 0, (0, 0)),
        matrix(4, 4, 2, NV_MAX, (0, 0)),
        matrix(1, 1, 0, 1, (IQ_MAX, IQ_MIN)),
    ]


def build(rng, count, flushes, gap_from, max_gap):
    """Items in presentation order. Markers close jobs, flushes fall among back-to-back items."""
    items = []
    bank = 0
    specials = directed()
    job_left = rng.randint(1, 12)
    flush_at = sorted(rng.sample(range(8, count - 4), flushes)) if flushes else []
    for number in range(count):
        matrix = specials.pop(0) if specials else random_matrix(rng, rng.choice(KINDS))
        gap = 0 if number < gap_from else rng.choice([0, 0, 1, 3, 15, 16, 17, rng.randint(0, max_gap)])
        items.append(dict(matrix, kind=KIND_MATRIX, gap=gap, marker=0, bank=bank,
                          subcarrier=rng.randint(0, (1 << SUB_W) - 1)))
        job_left -= 1
        if job_left == 0 or number == count - 1:
            gap = 0 if number < gap_from else rng.choice([0, 0, 5, 20])
            items.append({"kind": KIND_MARKER, "gap": gap, "marker": 1, "bank": bank,
                          "subcarrier": 0, "nt": 0, "nr": 0, "modulation": 0, "nv": 0,
                          "h": [[(0, 0)] * 4 for _ in range(4)]})
            bank ^= 1
            job_left = rng.randint(1, 12)
        if number in flush_at:
            # The wait after the last acceptance leaves a few matrices in flight
            items.append({"kind": KIND_FLUSH, "gap": rng.choice([20, 40, 60, 90, 100]),
                          "length": rng.randint(1, 4)})
    return items


def write_files(items, stim_path, expect_path):
    with open(stim_path, "w") as stim, open(expect_path, "w") as expect:
        for number, item in enumerate(items):
            if item["kind"] == KIND_FLUSH:
                stim.write(f"{KIND_FLUSH} {item['gap']} {item['length']:x}\n")
                expect.write(f"{number} {KIND_FLUSH} 0 0 0\n")
                continue
            stim.write(f"{item['kind']} {item['gap']} {pack_qr_in(item):x}\n")
            entry = expected_entry(item) if item["kind"] == KIND_MATRIX else 0
            expect.write(f"{number} {item['kind']} {item['bank']} {item['subcarrier']:x} {entry:x}\n")


def bound_check(rng, extra):
    """Floating QR bound of the specification on channels with |h| <= 2 and nv >= 2^-8."""
    import lsd_float as ref  # noqa: E402, pylint: disable=import-outside-toplevel
    worst_r = (0.0, None)
    worst_qh = (0.0, None)
    cases = 0
    kinds = ["disc", "disc", "disc", "twin", "zero_column"]
    for _ in range(extra):
        item = random_matrix(rng, rng.choice(kinds))
        for row in range(item["nr"]):
            for column in range(item["nt"]):
                item["h"][row][column] = small_iq(rng, 2.0)
        if rng.random() < 0.3 and item["nt"] >= 2:
            first, second = rng.sample(range(item["nt"]), 2)
            for row in range(item["nr"]):
                item["h"][row][second] = item["h"][row][first]
        item["nv"] = rng.choice([64, 64, 65, 128, 1024, 16384, NV_MAX, rng.randint(64, NV_MAX)])
        nt, nr = item["nt"], item["nr"]
        h = [[item["h"][row][column] for column in range(nt)] for row in range(nr)]
        r_error, qh_error = ref.qr_bound_check(h, item["nv"], item["modulation"], nt, nr)
        case = f"nt={nt} nr={nr} modulation={item['modulation']} nv={item['nv']} h={h}"
        cases += 1
        if r_error > worst_r[0]:
            worst_r = (r_error, case)
        if qh_error > worst_qh[0]:
            worst_qh = (qh_error, case)
    failed = False
    for name, (error, case), bound in (("R'", worst_r, ref.R_BOUND), ("Q^H", worst_qh, ref.QH_BOUND)):
        verdict = "within" if error <= bound else "EXCEEDS"
        print(f"{name}: worst error 2^{math.log2(max(error, 1e-30)):.2f} over {cases} channels, "
              f"{verdict} the bound 2^{math.log2(bound):.0f}")
        if error > bound:
            failed = True
            print(f"  worst case: {case}")
    return failed


def write_rsqrt_cases(rng, path):
    """Every u of the normalised range once, and the shifts around every power of two."""
    norms = list(range(1 << 14, 1 << 16))
    for bit in range(33):
        for offset in (-2, -1, 0, 1, 2):
            value = (1 << bit) + offset
            if 0 <= value < (1 << 32):
                norms.append(value)
    norms += [rng.randint(0, (1 << 32) - 1) for _ in range(2000)]
    norms += [rng.randint(0, 1 << 26) for _ in range(2000)]
    with open(path, "w") as out:
        for norm in norms:
            w, s = model.rsqrt(norm)
            out.write(f"{norm:x} {w:x} {s:x}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=200)
    parser.add_argument("--flushes", type=int, default=2)
    parser.add_argument("--gap-from", type=int, default=None,
                        help="first matrix that may have a gap (default: half way)")
    parser.add_argument("--max-gap", type=int, default=40)
    parser.add_argument("--stim")
    parser.add_argument("--expect")
    parser.add_argument("--rsqrt", help="write the rsqrt cases to this file and exit")
    parser.add_argument("--bound", type=int, default=0,
                        help="check the floating QR bound on this many channels and exit")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    if args.rsqrt:
        write_rsqrt_cases(rng, args.rsqrt)
        return
    if args.bound:
        sys.exit(1 if bound_check(rng, args.bound) else 0)
    gap_from = args.count // 2 if args.gap_from is None else args.gap_from
    items = build(rng, args.count, args.flushes, gap_from, args.max_gap)
    write_files(items, args.stim, args.expect)


if __name__ == "__main__":
    main()

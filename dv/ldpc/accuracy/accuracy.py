#!/usr/bin/env python3
"""Frame error rates of the bit-true LDPC model against floating-point min-sum and sum-product."""

import argparse
import math
import os
import pathlib
import sys
import time
from multiprocessing import Pool

os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
import lsd_ldpc_encoder as encoder  # noqa: E402
import lsd_ldpc_float as reference  # noqa: E402
import lsd_ldpc_model as model  # noqa: E402
from lsd_ldpc_codes import CODES  # noqa: E402

LIMIT = 8
TARGET_FER = 1e-2
RATIO_MAX = 1.25
MIN_ERRORS = 100

# Search
START_DB = (1.75, 2.25, 2.75, 3.25)
STEP_DB = 0.25
SEARCH_FRAMES = 3000
REFINE_FRAMES = 10000

# Final point: run until both decoders reach GOAL_ERRORS or the frame cap
GOAL_ERRORS = 200
MAX_FRAMES = 80000
BATCH = 1000


def frames(code_number, count, seed, ebn0_db):
    code = CODES[code_number]
    rng = np.random.default_rng(seed)
    words = np.array([encoder.encode(code_number, rng.integers(0, 2, code["k"])) for _ in range(count)])
    received, sigma = reference.bpsk_awgn(rng, words, ebn0_db, code["k"] / code["n"])
    return words, reference.float_llrs(received, sigma)


def frame_errors(code_number, words, bits):
    k = CODES[code_number]["k"]
    return np.any(bits[:, :k] != words[:, :k], axis=1)


def float_fer(code_number, ebn0_db, count, seed):
    errors = 0
    for start in range(0, count, BATCH):
        words, llrs = frames(code_number, min(BATCH, count - start), seed + [start], ebn0_db)
        result = reference.min_sum(code_number, llrs, LIMIT, True)
        errors += int(frame_errors(code_number, words, result.bits).sum())
    return errors / count, errors


def interpolate(low, high):
    """Point where log10(FER) crosses the target between two (dB, FER) points."""
    (x0, f0), (x1, f1) = low, high
    y0, y1 = math.log10(f0), math.log10(f1)
    if y0 == y1:
        return (x0 + x1) / 2
    return x0 + (math.log10(TARGET_FER) - y0) * (x1 - x0) / (y1 - y0)


def search(code_number, log):
    """Steps the float FER down through the target, then interpolates and refines once."""
    floor = 0.5 / SEARCH_FRAMES
    point = START_DB[code_number % 4]
    measured = {}
    while True:
        fer, errors = float_fer(code_number, point, SEARCH_FRAMES, [1, code_number, int(round(point * 100)) + 1000])
        measured[point] = max(fer, floor)
        log.append(f"search {point:.2f} dB float FER {fer:.2e} ({errors})")
        above = [x for x, f in measured.items() if f >= TARGET_FER]
        below = [x for x, f in measured.items() if f < TARGET_FER]
        if above and below and min(below) - max(above) <= STEP_DB + 1e-9:
            break
        point = round(point + (STEP_DB if not below else -STEP_DB), 2)
        if not -2.0 <= point <= 10.0:
            raise RuntimeError(f"no crossing of {TARGET_FER} between -2 and 10 dB")
    low = max(above)
    high = min(below)
    guess = interpolate((low, measured[low]), (high, measured[high]))

    # One refinement with more frames, then interpolation on the narrower bracket
    fer, errors = float_fer(code_number, guess, REFINE_FRAMES, [2, code_number])
    log.append(f"refine {guess:.3f} dB float FER {fer:.2e} ({errors})")
    fer = max(fer, 0.5 / REFINE_FRAMES)
    if fer >= TARGET_FER:
        final = interpolate((guess, fer), (high, measured[high]))
    else:
        final = interpolate((low, measured[low]), (guess, fer))
    return round(final, 2)


def measure(task):
    code_number, alpha = task
    begin = time.time()
    log = []
    point = search(code_number, log)

    # Paired frames: the three decoders see the same noise
    counts = {"frames": 0, "float": 0, "fixed": 0, "sum_product": 0, "only_float": 0, "only_fixed": 0}
    while counts["frames"] < MAX_FRAMES and min(counts["float"], counts["fixed"]) < GOAL_ERRORS:
        words, llrs = frames(code_number, BATCH, [3, code_number, counts["frames"]], point)
        float_wrong = frame_errors(code_number, words, reference.min_sum(code_number, llrs, LIMIT, True).bits)
        fixed = model.decode_batch(code_number, reference.quantize(llrs, alpha), LIMIT, True)
        fixed_wrong = frame_errors(code_number, words, fixed.bits)
        product_wrong = frame_errors(code_number, words, reference.sum_product(code_number, llrs).bits)
        counts["frames"] += BATCH
        counts["float"] += int(float_wrong.sum())
        counts["fixed"] += int(fixed_wrong.sum())
        counts["sum_product"] += int(product_wrong.sum())
        counts["only_float"] += int((float_wrong & ~fixed_wrong).sum())
        counts["only_fixed"] += int((fixed_wrong & ~float_wrong).sum())
    return code_number, point, counts, log, time.time() - begin


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--codes", type=int, nargs="*", default=list(range(len(CODES))))
    parser.add_argument("--processes", type=int, default=6)
    parser.add_argument("--alpha", type=float, default=reference.ALPHA)
    args = parser.parse_args()

    begin = time.time()
    print(f"LLR = round({args.alpha:g} * 2y / sigma^2) clipped to +-127, iteration limit {LIMIT}, "
          f"early termination on, {args.processes} processes", flush=True)

    # Longest codes first, so the pool drains evenly
    order = sorted(args.codes, key=lambda number: -CODES[number]["n"])
    results = {}
    with Pool(min(args.processes, len(order))) as pool:
        for code_number, point, counts, log, seconds in pool.imap_unordered(measure, [(number, args.alpha) for number in order]):
            results[code_number] = (point, counts)
            print(f"{CODES[code_number]['name']}: {'; '.join(log)}; final point {point:.2f} dB, "
                  f"{counts['frames']} frames, {seconds:.0f} s", flush=True)

    print()
    header = (f"{'code':<10} {'Eb/N0':>6} {'frames':>7} {'float FER':>16} {'bit-true FER':>16} {'ratio':>6} "
              f"{'only float':>10} {'only fixed':>10} {'sum-product FER':>17}")
    print(header)
    print("-" * len(header))
    misses = []
    for code_number in sorted(results):
        point, counts = results[code_number]
        name = CODES[code_number]["name"]
        total = counts["frames"]
        ratio = counts["fixed"] / counts["float"] if counts["float"] else math.inf
        print(f"{name:<10} {point:>6.2f} {total:>7} "
              f"{counts['float'] / total:>9.2e} ({counts['float']:>4}) "
              f"{counts['fixed'] / total:>9.2e} ({counts['fixed']:>4}) {ratio:>6.3f} "
              f"{counts['only_float']:>10} {counts['only_fixed']:>10} "
              f"{counts['sum_product'] / total:>9.2e} ({counts['sum_product']:>4})")
        if ratio > RATIO_MAX:
            misses.append(f"{name}: bit-true FER {ratio:.3f} times float at {point:.2f} dB")
        if min(counts["float"], counts["fixed"]) < MIN_ERRORS:
            misses.append(f"{name}: fewer than {MIN_ERRORS} frame errors "
                          f"(float {counts['float']}, bit-true {counts['fixed']})")
    missing = sorted(set(range(len(CODES))) - set(results))
    if missing:
        misses.append("codes not run: " + ", ".join(CODES[number]["name"] for number in missing))

    print()
    print(f"misses: {len(misses)}")
    for miss in misses:
        print(f"  {miss}")
    print(f"total {time.time() - begin:.0f} s")
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())

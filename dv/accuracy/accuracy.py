#!/usr/bin/env python3
"""Accuracy of the bit-true model against the floating-point K-best and exhaustive ML."""

import argparse
import itertools
import math
import pathlib
import sys
import time

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
import gen_case  # noqa: E402
import lsd_float as ref  # noqa: E402
import lsd_model as model  # noqa: E402

MOD_NAMES = ("QPSK", "16-QAM", "64-QAM", "256-QAM")
TARGET_BER = 1e-2
BER_TOLERANCE = 0.10
ML_AGREEMENT = 0.995

# About 5000 floating-point bit errors per BER point
BER_BITS = 500_000
ML_VECTORS = 10_000
ML_SNR = 20.0
ML_K = 12
REFERENCE_CHECKS = 40

# Search bracket of the bisection, in dB
BRACKETS = ((0.0, 24.0), (6.0, 30.0), (12.0, 36.0), (18.0, 42.0))


# Stimulus

def draw(seed, count, nt, nr, modulation):
    """Channels, symbols and unit noise, drawn once so every SNR sees the same realisations."""
    rng = np.random.default_rng(seed)
    m = model.points(modulation)
    gauss = rng.standard_normal((count, nr, nt, 2)) * math.sqrt(0.5) * 0.5
    h_int = gen_case.quantise(gauss, 8, 12)
    sent = rng.integers(0, m, size=(count, nt, 2))
    noise = rng.standard_normal((count, nr)) + 1j * rng.standard_normal((count, nr))
    return {"h_int": h_int, "sent": sent, "noise": noise, "nt": nt, "nr": nr,
            "modulation": modulation}


def noise_variance(snr_db, nt):
    return gen_case.noise_variance({"snr_db": snr_db}, nt)


def receive(stimulus, nv_int):
    m = model.points(stimulus["modulation"])
    amplitude = model.A_Q[stimulus["modulation"]] / 65536
    x = (2 * stimulus["sent"] - (m - 1)) * amplitude
    x = x[..., 0] + 1j * x[..., 1]
    h = complex_of(stimulus["h_int"])
    y = np.einsum("nij,nj->ni", h, x) + stimulus["noise"] * math.sqrt(nv_int / 2 / (1 << 14))
    return gen_case.quantise(np.stack([y.real, y.imag], axis=-1), 8, 12)


def complex_of(values):
    return (values[..., 0] + 1j * values[..., 1]) / 256


def snr_of(nv_int, nt):
    return 10 * math.log10(nt * 0.25 / (nv_int / (1 << 14)))


# Floating-point K-best, vectorised over vectors

def sorted_qr(h, nv):
    count, nr, nt = h.shape
    extended = np.concatenate([h, np.sqrt(nv)[:, None, None] * np.eye(nt)[None]], axis=1)
    work = extended.astype(complex)
    rows = np.arange(count)
    used = np.zeros((count, nt), dtype=bool)
    perm = np.zeros((count, nt), dtype=int)
    for k in range(nt):
        norms = np.einsum("nij,nij->nj", work.conj(), work).real
        norms[used] = np.inf
        pick = np.argmin(norms, axis=1)
        perm[:, k] = pick
        used[rows, pick] = True
        q = work[rows, :, pick]
        length = np.linalg.norm(q, axis=1)
        q = q / np.where(length > 0, length, 1)[:, None]
        r = np.einsum("ni,nij->nj", q.conj(), work)
        r[used] = 0
        work = work - q[:, :, None] * r[:, None, :]

    # same final factorisation as the scalar reference
    permuted = np.take_along_axis(extended, perm[:, None, :], axis=2)
    q, r = np.linalg.qr(permuted)
    signs = np.sign(np.diagonal(r, axis1=1, axis2=2).real)
    signs[signs == 0] = 1
    return q * signs[:, None, :], r * signs[:, :, None], perm


def kbest_float(y, h, nv, modulation, k):
    """Hard decisions (PAM index per stream and dimension) of the K-best with every child."""
    count, nr, nt = h.shape
    m = model.points(modulation)
    scale = ref.amplitude(modulation)
    q, r, perm = sorted_qr(h, nv)
    z = np.einsum("nij,ni->nj", q[:, :nr].conj(), y)

    # real-valued system
    depth = 2 * nt
    rr = np.zeros((count, depth, depth))
    zr = np.zeros((count, depth))
    zr[:, 0::2] = z.real
    zr[:, 1::2] = z.imag
    rs = r * scale
    rr[:, 0::2, 0::2] = rs.real
    rr[:, 0::2, 1::2] = -rs.imag
    rr[:, 1::2, 0::2] = rs.imag
    rr[:, 1::2, 1::2] = rs.real

    # tree
    values = 2 * np.arange(m) - (m - 1)
    rows = np.arange(count)[:, None]
    paths = np.zeros((count, 1, 0), dtype=int)
    peds = np.zeros((count, 1))
    for level in range(1, depth + 1):
        u = depth - level
        known = paths.shape[2]
        interference = np.einsum("nsc,nc->ns", 2 * paths - (m - 1),
                                 rr[:, u, depth - 1 - np.arange(known)])
        residual = (zr[:, u, None] - interference)[..., None] - rr[:, u, u, None, None] * values
        children = (peds[..., None] + residual ** 2).reshape(count, -1)
        keep = np.argsort(children, axis=1, kind="stable")[:, :min(k, children.shape[1])]
        paths = np.concatenate([paths[rows, keep // m], (keep % m)[..., None]], axis=2)
        peds = np.take_along_axis(children, keep, axis=1)

    # bias removal and back to original streams
    symbols = 2 * paths - (m - 1)
    metrics = peds - (nv * scale ** 2)[:, None] * (symbols ** 2).sum(axis=2)
    best = paths[np.arange(count), np.argmin(metrics, axis=1)]
    out = np.zeros((count, nt, 2), dtype=int)
    for column in range(depth):
        u = depth - 1 - column
        out[np.arange(count), perm[:, u // 2], u % 2] = best[:, column]
    return out


def ml_metrics(y, h, modulation):
    nt = h.shape[2]
    m = model.points(modulation)
    grid = np.array(list(itertools.product(range(m), repeat=2 * nt))).reshape(-1, nt, 2)
    x = ((2 * grid - (m - 1)) * ref.amplitude(modulation)) @ np.array([1, 1j])
    distance = (np.abs(y[:, None, :] - np.einsum("nij,cj->nci", h, x)) ** 2).sum(axis=2)
    return grid, distance


def gray_bits(indices, modulation):
    width = model.bits_per_dim(modulation)
    gray = indices ^ (indices >> 1)
    shifts = width - 1 - np.arange(width)
    return ((gray[..., None] >> shifts) & 1).reshape(len(indices), -1)


# Bit-true model

def run_model(stimulus, y_int, nv_int, k):
    nt, nr, modulation = stimulus["nt"], stimulus["nr"], stimulus["modulation"]
    cfg = {"nt": nt, "nr": nr, "modulation": modulation, "k": k, "llr_shift": 0,
           "llr_clip": 127}
    out = np.zeros((len(y_int), 32), dtype=int)
    for n in range(len(y_int)):
        h = [[tuple(int(v) for v in stimulus["h_int"][n, i, j]) for j in range(nt)]
             for i in range(nr)]
        y = [tuple(int(v) for v in y_int[n, i]) for i in range(nr)]
        entry = model.pack_entry(model.qr_fixed(h, nv_int, modulation, nt, nr))
        llr, _ = model.detect_vector(entry, True, y, cfg)
        out[n] = llr
    return out


def llr_lanes(llr, nt, modulation):
    width = model.bits_per_dim(modulation)
    lanes = [8 * t + q for t in range(nt) for q in range(2 * width)]
    return llr[:, lanes]


def hard_indices(bits, nt, modulation):
    width = model.bits_per_dim(modulation)
    gray = (bits.reshape(len(bits), nt, 2, width) << (width - 1 - np.arange(width))).sum(axis=3)
    index = gray.copy()
    shift = gray >> 1
    while shift.any():
        index ^= shift
        shift >>= 1
    return index


# Statistics

def ratio_interval(fixed, floating):
    """Ratio of two paired totals with a 95 % interval that treats vectors as the samples."""
    ratio = fixed.sum() / floating.sum()
    spread = math.sqrt(((fixed - ratio * floating) ** 2).sum()) / floating.sum()
    return ratio, 1.96 * spread


def ber_interval(errors, width):
    count = len(errors)
    ber = errors.sum() / (count * width)
    return ber, 1.96 * errors.std(ddof=1) * math.sqrt(count) / (count * width)


# BER at the 1e-2 point

def float_ber(stimulus, snr_db, k, cache):
    nt = stimulus["nt"]
    nv_int = noise_variance(snr_db, nt)
    if nv_int not in cache:
        y = complex_of(receive(stimulus, nv_int))
        h = complex_of(stimulus["h_int"])
        nv = np.full(len(y), nv_int / (1 << 14))
        decided = kbest_float(y, h, nv, stimulus["modulation"], k)
        errors = (gray_bits(decided, stimulus["modulation"])
                  != gray_bits(stimulus["sent"], stimulus["modulation"])).sum(axis=1)
        cache[nv_int] = errors
    width = 2 * nt * model.bits_per_dim(stimulus["modulation"])
    return cache[nv_int].sum() / (len(cache[nv_int]) * width)


def bisect_snr(stimulus, k, bracket):
    nt = stimulus["nt"]
    cache = {}
    low, high = bracket
    if not (float_ber(stimulus, low, k, cache) > TARGET_BER > float_ber(stimulus, high, k, cache)):
        return None, cache
    while noise_variance(low, nt) - noise_variance(high, nt) > 1 and high - low > 0.001:
        middle = (low + high) / 2
        if float_ber(stimulus, middle, k, cache) > TARGET_BER:
            low = middle
        else:
            high = middle

    # nv is quantised, so take the neighbour closer to the target on a log scale
    nv_int = min((noise_variance(low, nt), noise_variance(high, nt)),
                 key=lambda nv: abs(math.log(max(float_ber(stimulus, snr_of(nv, nt), k, cache),
                                                 1e-12) / TARGET_BER)))
    return nv_int, cache


def ber_point(modulation, k, scale):
    nt = nr = 4
    width = 2 * nt * model.bits_per_dim(modulation)
    count = max(200, int(BER_BITS * scale) // width)
    stimulus = draw(100 + modulation, count, nt, nr, modulation)
    begin = time.time()
    nv_int, cache = bisect_snr(stimulus, k, BRACKETS[modulation])
    if nv_int is None:
        return {"modulation": modulation, "k": k, "vectors": count, "failed":
                f"the floating BER does not cross {TARGET_BER:g} inside {BRACKETS[modulation]} dB"}
    snr = snr_of(nv_int, nt)
    float_errors = cache[nv_int]
    float_time = time.time() - begin

    # bit-true model on the same channels and noise
    begin = time.time()
    y_int = receive(stimulus, nv_int)
    llr = llr_lanes(run_model(stimulus, y_int, nv_int, k), nt, modulation)
    fixed_errors = ((llr < 0).astype(int) != gray_bits(stimulus["sent"], modulation)).sum(axis=1)
    fixed_time = time.time() - begin

    # scalar reference on the first vectors
    y = complex_of(y_int[:REFERENCE_CHECKS])
    h = complex_of(stimulus["h_int"][:REFERENCE_CHECKS])
    nv = np.full(len(y), nv_int / (1 << 14))
    batch = kbest_float(y, h, nv, modulation, k)
    reference_mismatches = sum(
        not np.array_equal(ref.kbest_hard(y[n], h[n], nv[n], modulation, k), batch[n])
        for n in range(len(y)))

    neighbours = {nv: cache[nv].sum() / (count * width) for nv in (nv_int - 1, nv_int + 1)
                  if nv in cache}
    float_ber_value, float_half = ber_interval(float_errors, width)
    fixed_ber_value, fixed_half = ber_interval(fixed_errors, width)
    ratio, ratio_half = ratio_interval(fixed_errors, float_errors)
    return {"modulation": modulation, "k": k, "vectors": count, "bits": count * width,
            "snr": snr, "nv_int": nv_int, "float_ber": float_ber_value,
            "float_half": float_half, "float_errors": int(float_errors.sum()),
            "fixed_ber": fixed_ber_value, "fixed_half": fixed_half,
            "fixed_errors": int(fixed_errors.sum()), "ratio": ratio, "ratio_half": ratio_half,
            "zero_llrs": int((llr == 0).sum()), "reference_mismatches": reference_mismatches,
            "neighbours": neighbours,
            "float_time": float_time, "fixed_time": fixed_time,
            "passed": abs(ratio - 1) <= BER_TOLERANCE and reference_mismatches == 0}


# Agreement with exhaustive ML

def ml_agreement(scale):
    nt = nr = 2
    modulation = 1
    count = max(4000, int(ML_VECTORS * scale))
    stimulus = draw(200, count, nt, nr, modulation)
    nv_int = noise_variance(ML_SNR, nt)
    begin = time.time()
    y_int = receive(stimulus, nv_int)
    y = complex_of(y_int)
    h = complex_of(stimulus["h_int"])
    grid, distance = ml_metrics(y, h, modulation)
    ml = grid[np.argmin(distance, axis=1)]

    llr = llr_lanes(run_model(stimulus, y_int, nv_int, ML_K), nt, modulation)
    detected = hard_indices((llr < 0).astype(int), nt, modulation)
    agree = np.all(detected == ml, axis=(1, 2))

    # scalar reference on the first vectors
    reference_mismatches = sum(not np.array_equal(ref.ml_hard(y[n], h[n], modulation), ml[n])
                               for n in range(REFERENCE_CHECKS))

    shape = (model.points(modulation),) * (2 * nt)

    def metric_of(indices):
        column = np.ravel_multi_index(tuple(indices.reshape(count, -1).T), shape)
        return distance[np.arange(count), column]

    gap = metric_of(detected) - metric_of(ml)
    nv = nv_int / (1 << 14)
    misses = [(int(n), stimulus["sent"][n], ml[n], detected[n], gap[n], gap[n] / nv,
               int((llr[n] == 0).sum())) for n in np.flatnonzero(~agree)]
    rate = agree.mean()
    half = 1.96 * math.sqrt(rate * (1 - rate) / count)
    return {"vectors": count, "snr": snr_of(nv_int, nt), "nv_int": nv_int, "agreement": rate,
            "half": half, "misses": misses, "reference_mismatches": reference_mismatches,
            "time": time.time() - begin,
            "passed": rate >= ML_AGREEMENT and reference_mismatches == 0}


# Report

def symbols_text(indices):
    return " ".join(f"{i},{q}" for i, q in indices)


def print_ber(result):
    name = f"4x4 {MOD_NAMES[result['modulation']]} K={result['k']}"
    if "failed" in result:
        print(f"{name}: {result['failed']}")
        return
    print(f"{name}: {result['vectors']} vectors ({result['bits']} bits) at "
          f"{result['snr']:.2f} dB (nv {result['nv_int']}/2^14)")
    if result["neighbours"]:
        print("    floating BER at the neighbouring nv: " + ", ".join(
            f"{nv}/2^14 {ber:.4e}" for nv, ber in sorted(result["neighbours"].items())))
    print(f"    floating BER {result['float_ber']:.4e} +- {result['float_half']:.1e} "
          f"({result['float_errors']} errors), fixed {result['fixed_ber']:.4e} "
          f"+- {result['fixed_half']:.1e} ({result['fixed_errors']} errors)")
    print(f"    ratio {result['ratio']:.4f} +- {result['ratio_half']:.4f} (95 %), "
          f"zero LLRs {result['zero_llrs']}, scalar reference mismatches "
          f"{result['reference_mismatches']} of {REFERENCE_CHECKS}, "
          f"{result['float_time']:.0f} s floating, {result['fixed_time']:.0f} s model")


def print_ml(result):
    print(f"2x2 16-QAM K={ML_K} at {result['snr']:.2f} dB (nv {result['nv_int']}/2^14): "
          f"{result['vectors']} vectors, agreement {result['agreement']:.4%} "
          f"+- {result['half']:.2%} (95 %), {len(result['misses'])} misses, scalar reference "
          f"mismatches {result['reference_mismatches']} of {REFERENCE_CHECKS}, "
          f"{result['time']:.0f} s")
    if result["misses"]:
        print("    misses (PAM index I,Q per stream; metric difference detected minus ML)")
        print(f"    {'vector':>6}  {'sent':<9}  {'ML':<9}  {'detected':<9}  "
              f"{'difference':>10}  {'/ nv':>7}  zero LLRs")
        for n, sent, ml, detected, gap, relative, zeros in result["misses"]:
            print(f"    {n:>6}  {symbols_text(sent):<9}  {symbols_text(ml):<9}  "
                  f"{symbols_text(detected):<9}  {gap:>10.3e}  {relative:>7.4f}  {zeros}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--k", type=int, nargs="+", default=[10, 12],
                        help="K values of the 4x4 BER points")
    parser.add_argument("--scale", type=float, default=1.0,
                        help="vector count factor, below 1 for a quick look that proves nothing")
    args = parser.parse_args()
    begin = time.time()

    rows = []
    ml = ml_agreement(args.scale)
    print_ml(ml)
    rows.append(("2x2 16-QAM 20 dB", f"K={ML_K}", f"ML agreement >= {ML_AGREEMENT:.1%}",
                 f"{ml['agreement']:.4%}", ml["passed"]))
    sys.stdout.flush()

    for k in args.k:
        for modulation in range(4):
            result = ber_point(modulation, k, args.scale)
            print_ber(result)
            sys.stdout.flush()
            if "failed" in result:
                rows.append((f"4x4 {MOD_NAMES[modulation]}", f"K={k}", "BER point found",
                             "no crossing", False))
            else:
                rows.append((f"4x4 {MOD_NAMES[modulation]} {result['snr']:.2f} dB", f"K={k}",
                             f"|fixed/float - 1| <= {BER_TOLERANCE:.2f}",
                             f"{result['ratio'] - 1:+.4f}", result["passed"]))

    print()
    print(f"{'case':<26}  {'K':<5}  {'target':<26}  {'measured':>9}  result")
    for case, k, target, measured, passed in rows:
        print(f"{case:<26}  {k:<5}  {target:<26}  {measured:>9}  {'pass' if passed else 'MISS'}")
    if args.scale != 1.0:
        print(f"vector counts scaled by {args.scale}, so this run does not count")
    missed = sum(not row[4] for row in rows)
    print(f"{len(rows) - missed} of {len(rows)} targets met, {time.time() - begin:.0f} s")
    return 1 if missed or args.scale != 1.0 else 0


if __name__ == "__main__":
    sys.exit(main())

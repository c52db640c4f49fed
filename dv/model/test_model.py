#!/usr/bin/env python3
"""Self-checks of the bit-true model against brute force and floating-point references."""

import json
import math
import pathlib
import re
import shutil
import sys
import time
import traceback

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(HERE))
import gen_case  # noqa: E402
import lsd_float as ref  # noqa: E402
import lsd_model as model  # noqa: E402

MOD_NAMES = ("QPSK", "16-QAM", "64-QAM", "256-QAM")


def random_channel(rng, nt, nr, kind="rayleigh"):
    if kind == "rayleigh":
        h = (rng.standard_normal((nr, nt)) + 1j * rng.standard_normal((nr, nt))) * math.sqrt(0.5) * 0.5
    elif kind == "disc":
        h = (rng.uniform(-2, 2, (nr, nt)) + 1j * rng.uniform(-2, 2, (nr, nt)))
    elif kind == "collinear":
        base = (rng.standard_normal(nr) + 1j * rng.standard_normal(nr)) * 0.7
        spread = rng.choice([0.0, 0.01, 0.05])
        h = base[:, None] + spread * (rng.standard_normal((nr, nt)) + 1j * rng.standard_normal((nr, nt)))
    else:
        raise ValueError(kind)
    magnitude = np.abs(h)
    h = np.where(magnitude > 2, h / np.maximum(magnitude, 1e-30) * 2, h)
    q = np.floor(np.stack([h.real, h.imag], axis=-1) * 256 + 0.5).astype(int)
    # rounding can push a magnitude-2 entry just past 2, so pull it back inside
    while True:
        too_big = (q[..., 0] ** 2 + q[..., 1] ** 2) > 512 ** 2
        if not too_big.any():
            break
        q[too_big] -= np.sign(q[too_big])
    return [[(int(q[i, j, 0]), int(q[i, j, 1])) for j in range(nt)] for i in range(nr)]


def random_y(rng, nr, full_scale=False):
    limit = 2048 if full_scale else 400
    return [(int(rng.integers(-limit, limit)), int(rng.integers(-limit, limit))) for _ in range(nr)]


def random_cfg(rng, nt=None, modulation=None):
    nt = nt or int(rng.integers(1, 5))
    return {"nt": nt, "nr": int(rng.integers(nt, 5)),
            "modulation": int(rng.integers(0, 4)) if modulation is None else modulation,
            "k": int(rng.integers(4, 13)), "llr_shift": int(rng.integers(0, 4)),
            "llr_clip": int(rng.integers(0, 128))}


# Reciprocal square root

def check_rsqrt(report):
    # The mantissa is truncated after Newton, so it may sit one LSB low, and a wide input loses
    # up to 2^-14 of its value in the normalisation, so we allow 1.5 LSB against the normalised
    # input and 2^-13.5 relative against the raw one.
    rng = np.random.default_rng(11)
    failures = []
    worst_lsb = 0.0
    for u in range(1 << 14, 1 << 16):
        w, s = model.rsqrt(u)
        error = abs(w - 2.0 ** 15 / math.sqrt(u * 2.0 ** -16))
        worst_lsb = max(worst_lsb, error)
        if error > 1.5 or s != 8:
            failures.append(f"rsqrt({u}) = ({w}, {s})")
    inputs = list(range(1, 1 << 14)) + [int(v) for v in rng.integers(1 << 16, 1 << 32, 30000)]
    inputs += [(1 << b) for b in range(32)] + [(1 << b) - 1 for b in range(1, 33)]
    worst_relative = 0.0
    for n in inputs:
        w, s = model.rsqrt(n)
        exact = 1.0 / math.sqrt(n * 2.0 ** -16)
        relative = abs(w * 2.0 ** -15 * 2.0 ** (8 - s) / exact - 1)
        worst_relative = max(worst_relative, relative)
        if relative > 2 ** -13.5 or not (1 << 15) <= w <= (1 << 16):
            failures.append(f"rsqrt({n}) = ({w}, {s}), relative error {relative:.2e}")
    if model.rsqrt(0) != model.rsqrt(1):
        failures.append("rsqrt(0) differs from rsqrt(1)")
    if len(model.rsqrt_table()) != 96:
        failures.append("the table does not have 96 entries")
    report.append(f"rsqrt: worst {worst_lsb:.3f} LSB over every normalised input (limit 1.5), "
                  f"worst relative 2^{math.log2(worst_relative):.2f} over {len(inputs)} inputs "
                  f"(limit 2^-13.5)")
    return failures[:10]


# QR against floating point

def check_qr_bound(report):
    rng = np.random.default_rng(12)
    failures = []
    for kind, trials in (("rayleigh", 200), ("disc", 200), ("collinear", 400)):
        worst = {"r": (0.0, None), "qh": (0.0, None)}
        for _ in range(trials):
            nt = int(rng.integers(1, 5))
            nr = int(rng.integers(nt, 5))
            modulation = int(rng.integers(0, 4))
            nv = int(rng.choice([64, 64, 65, 128, 1024, 16384, 65535, int(rng.integers(64, 65536))]))
            h = random_channel(rng, nt, nr, kind)
            r_error, qh_error = ref.qr_bound_check(h, nv, modulation, nt, nr)
            case = f"{nt}x{nr} {MOD_NAMES[modulation]} nv={nv}"
            if r_error > worst["r"][0]:
                worst["r"] = (r_error, case)
            if qh_error > worst["qh"][0]:
                worst["qh"] = (qh_error, case)
        for name, bound in (("R'", ref.R_BOUND), ("Q^H", ref.QH_BOUND)):
            error, case = worst["r" if name == "R'" else "qh"]
            line = (f"{kind} channels ({trials}): {name} worst error 2^{math.log2(error):.2f}, "
                    f"bound 2^{math.log2(bound):.0f}, at {case}")
            report.append(line)
            if error > bound:
                failures.append(line)
    return failures


# Child order

def brute_order(b, rho, m):
    return sorted(range(m), key=lambda x: ((b - rho * model.symbol(x, m)) ** 2, x))


def check_child_order(report):
    rng = np.random.default_rng(13)
    cases = []
    for m in (2, 4, 8, 16):
        for _ in range(3000):
            rho = int(rng.integers(0, 1 << 15))
            cases.append((int(rng.integers(-(1 << 16), 1 << 16)), rho, m))
        for _ in range(300):
            rho = int(rng.integers(1, 1 << 15))
            j = int(rng.integers(0, m - 1))
            cases.append((rho * (2 * j + 2 - m), rho, m))
            x = int(rng.integers(0, m))
            cases.append((rho * model.symbol(x, m), rho, m))
            cases.append((int(rng.integers(-(1 << 16), 1 << 16)), 0, m))
        for b in (-(1 << 16), (1 << 16) - 1, 0, 1, -1):
            for rho in (0, 1, (1 << 15) - 1):
                cases.append((b, rho, m))
    failures = []
    ties = 0
    for b, rho, m in cases:
        expected = brute_order(b, rho, m)
        residuals = [(b - rho * model.symbol(x, m)) ** 2 for x in range(m)]
        ties += len(set(residuals)) < m
        got = model.child_order(b, rho, m)
        if got != expected:
            failures.append(f"child_order({b}, {rho}, {m}) = {got}, brute force {expected}")
    report.append(f"child order: {len(cases)} cases, {ties} with equal squared residuals")
    return failures[:10]


# Search and LLRs against brute force

def brute_search(z_real, rr, nt, modulation, k):
    m = model.points(modulation)
    depth = 2 * nt
    parents = [((), 0)]
    levels = []
    for level in range(1, depth + 1):
        u = depth - level
        count = m if level == 1 else min(m, 4)
        children = []
        for path, ped in parents:
            b = z_real[u] - sum(rr[u][depth - 1 - i] * model.symbol(x, m) for i, x in enumerate(path))
            b = max(-(1 << 16), min((1 << 16) - 1, b))
            ranked = sorted(range(m), key=lambda x: ((b - rr[u][u] * model.symbol(x, m)) ** 2, x))
            for x in ranked[:count]:
                child = path + (x,)
                label = sum(v << (28 - 4 * i) for i, v in enumerate(child))
                children.append((ped + (b - rr[u][u] * model.symbol(x, m)) ** 2, label, child))
        children.sort(key=lambda node: (node[0], node[1]))
        parents = [(path, ped) for ped, _, path in children[:min(k, len(children))]]
        nodes = []
        for ped, label, path in children[:min(k, len(children))]:
            if level < depth:
                b = z_real[u - 1] - sum(rr[u - 1][depth - 1 - i] * model.symbol(x, m)
                                        for i, x in enumerate(path))
                b = max(-(1 << 16), min((1 << 16) - 1, b))
            else:
                b = 0
            nodes.append((ped, label, b))
        levels.append(nodes)
    return levels


def brute_llrs(final_list, entry, nt, modulation, llr_shift, llr_clip):
    m = model.points(modulation)
    width = int(math.log2(m))
    depth = 2 * nt
    rows = []
    for ped, label, _ in final_list:
        index = {}
        for level in range(1, depth + 1):
            index[depth - level] = (label >> (32 - 4 * level)) & 15
        total = sum((2 * x - m + 1) ** 2 for x in index.values())
        metric = ped - entry["beta"] * total
        bits = {}
        for u, x in index.items():
            gray = format(x ^ (x >> 1), f"0{width}b")
            stream = entry["perm"][u // 2]
            offset = 8 * stream + (width if u & 1 else 0)
            for q, char in enumerate(gray):
                bits[offset + q] = int(char)
        rows.append((metric, bits))
    out = [0] * 32
    for lane in range(32):
        if lane % 8 >= 2 * width or lane // 8 >= nt:
            continue
        zero = [metric for metric, bits in rows if bits[lane] == 0]
        one = [metric for metric, bits in rows if bits[lane] == 1]
        if not one:
            out[lane] = llr_clip
        elif not zero:
            out[lane] = -llr_clip
        else:
            shift = 24 + llr_shift
            value = ((min(one) - min(zero)) * entry["inv_nv"] + 2 ** (shift - 1)) // 2 ** shift
            value = min(127, max(-127, value))
            if value == 0:
                value = (min(one) > min(zero)) - (min(one) < min(zero))
            out[lane] = value
    return out


def check_llr_rounding(failures):
    """Directed 1x1 QPSK lists around the rounding step, returns the number of lanes checked."""
    # With inv_nv = 2^15 and llr_shift = 0, differences from -256 to 255 round to zero.
    # The inv_nv = 0 rows round every difference to zero, so only the metrics give the sign.
    cases = (
        (1 << 15, (1000, 1255, 1256, 5000), [1, 1]),
        (1 << 15, (1256, 1000, 1257, 5000), [-1, 1]),
        (1 << 15, (1257, 5000, 1000, 1000), [0, -1]),
        (0, (1257, 5000, 1000, 1000), [0, -1]),
        (0, (1000, 1255, 1256, 5000), [1, 1]),
    )
    lanes = 0
    for inv_nv, peds, expected in cases:
        entry = {"perm": [0, 1, 2, 3], "beta": 0, "inv_nv": inv_nv}
        final = [(ped, (index >> 1) << 28 | (index & 1) << 24, 0)
                 for index, ped in enumerate(peds)]
        for name, function in (("model", model.llrs), ("brute force", brute_llrs)):
            got = function(final, entry, 1, 0, 0, 127)
            if got != expected + [0] * 30:
                failures.append(f"{name} LLRs {got[:2]} for metrics {peds} and inv_nv {inv_nv}, "
                                f"expected {expected}")
        lanes += len(expected)
    return lanes


def search_cases(rng):
    for trial in range(220):
        cfg = random_cfg(rng)
        kind = ("rayleigh", "rayleigh", "disc", "collinear")[trial % 4]
        nv = int(rng.choice([0, 64, 300, 2000, 65535, int(rng.integers(0, 65536))]))
        h = random_channel(rng, cfg["nt"], cfg["nr"], kind)
        entry = model.qr_fixed(h, nv, cfg["modulation"], cfg["nt"], cfg["nr"])
        y = random_y(rng, cfg["nr"], full_scale=trial % 7 == 0)
        yield cfg, entry, y


def check_search_and_llrs(report):
    rng = np.random.default_rng(14)
    failures = []
    count = 0
    clipped = 0
    small = 0
    for cfg, entry, y in search_cases(rng):
        nt, modulation, k = cfg["nt"], cfg["modulation"], cfg["k"]
        z_real = model.rotate(entry, y, nt, cfg["nr"])
        rr = model.real_r(entry, nt)
        got = model.search(z_real, rr, nt, modulation, k, levels=True)
        expected = brute_search(z_real, rr, nt, modulation, k)
        sizes = model.list_sizes(nt, modulation, k)
        if [len(level) for level in got] != sizes:
            failures.append(f"{cfg}: list sizes {[len(level) for level in got]}, expected {sizes}")
        if got != expected:
            failures.append(f"{cfg}: K-best lists differ from brute force")
            continue
        llr = model.llrs(got[-1], entry, nt, modulation, cfg["llr_shift"], cfg["llr_clip"])
        brute = brute_llrs(got[-1], entry, nt, modulation, cfg["llr_shift"], cfg["llr_clip"])
        if llr != brute:
            failures.append(f"{cfg}: LLRs {llr} differ from brute force {brute}")
        detected, error = model.detect_vector(model.pack_entry(entry), True, y, cfg)
        if detected != llr or error:
            failures.append(f"{cfg}: detect_vector differs from the step-by-step result")
        clipped += sum(abs(v) == cfg["llr_clip"] for v in llr)
        small += sum(abs(v) == 1 for v in llr)
        count += 1
    if model.detect_vector(None, False, [(0, 0)], {}) != ([0] * 32, 1):
        failures.append("unloaded vector is not all zero with the error flag")
    report.append(f"search and LLRs: {count} vectors match brute force, {clipped} lanes at the "
                  f"clip, {small} lanes at +-1")

    directed = check_llr_rounding(failures)
    report.append(f"LLR rounding: {directed} directed lanes near zero, ties and both signs, match")
    return failures[:10]


# Bias removal

def check_bias(report):
    rng = np.random.default_rng(15)
    failures = []
    worst_float = 0.0
    worst_ratio = 0.0
    for trial in range(60):
        nt = int(rng.integers(1, 5))
        nr = int(rng.integers(nt, 5))
        modulation = int(rng.integers(0, 4))
        m = model.points(modulation)
        scale = ref.amplitude(modulation)
        h_int = random_channel(rng, nt, nr)
        nv_int = int(rng.integers(64, 20000))
        nv = nv_int / (1 << 14)
        h = ref.to_complex(h_int, 8)
        y_int = random_y(rng, nr)
        y = ref.to_complex(y_int, 8)

        # floating point: exact up to rounding
        entry = model.qr_fixed(h_int, nv_int, modulation, nt, nr)
        perm = entry["perm"][:nt]
        q, r = ref.qr_permuted(h, nv, perm)
        z = q[:nr].conj().T @ y
        constant = np.vdot(y, y).real - np.vdot(z, z).real
        for _ in range(20):
            index = rng.integers(0, m, size=(nt, 2))
            s = (2 * index - (m - 1)) @ np.array([1, 1j])
            x = scale * s
            ped = np.sum(np.abs(z - r @ x[perm]) ** 2)
            metric = ped - nv * np.sum(np.abs(x) ** 2)
            expected = np.sum(np.abs(y - h @ x) ** 2) - constant
            worst_float = max(worst_float, abs(metric - expected))
            if abs(metric - expected) > 1e-9 * (1 + abs(expected)):
                failures.append(f"float bias: {metric} against {expected}")

        # fixed point: every final candidate within a bound from this channel's QR errors
        r_error, qh_error = ref.qr_bound_check(h_int, nv_int, modulation, nt, nr)
        cfg = {"nt": nt, "nr": nr, "modulation": modulation, "k": 12}
        z_real = model.rotate(entry, y_int, nt, nr)
        final = model.search(z_real, model.real_r(entry, nt), nt, modulation, 12)
        rr_float, z_float = ref.real_system(r * scale, z)
        z_error = sum(qh_error * (abs(v.real) + abs(v.imag)) for v in y) + 2.0 ** -12
        beta_error = abs(entry["beta"] / 2.0 ** 22 - nv * scale ** 2)
        for ped, label, _ in final:
            rows = model.candidate_points(label, nt)
            symbols = np.array([model.symbol(x, m) for x in rows], dtype=float)
            residual = z_float - rr_float @ symbols
            delta = z_error + r_error * np.abs(np.triu(np.ones((2 * nt, 2 * nt))) @ np.abs(symbols))
            bound = np.sum(2 * np.abs(residual) * delta + delta ** 2) + beta_error * np.sum(symbols ** 2)
            fixed_metric = (ped - entry["beta"] * int(np.sum(symbols ** 2))) / 2.0 ** 22
            index = np.zeros((nt, 2), dtype=int)
            for u, x in enumerate(rows):
                index[perm[u // 2], u % 2] = x
            x = scale * ((2 * index - (m - 1)) @ np.array([1, 1j]))
            expected = np.sum(np.abs(y - h @ x) ** 2) - constant
            worst_ratio = max(worst_ratio, abs(fixed_metric - expected) / bound)
            if abs(fixed_metric - expected) > bound:
                failures.append(f"{cfg}: fixed metric {fixed_metric} against {expected}, bound {bound}")
    report.append(f"bias: float worst {worst_float:.2e}, fixed worst at {worst_ratio:.2f} of its bound")
    return failures[:10]


# Schedule

def acceptance_holds(vectors, done, number, a, num_cores):
    """Conditions of the acceptance rule for vector number accepted in cycle a."""
    cfg = vectors[number]["cfg"]
    nt = cfg["nt"]
    p, ii, latency, s1 = model.figures(nt, cfg["modulation"], cfg["k"], num_cores)
    slot = (number // num_cores) % 2
    t = a + nt + 6
    s = t + 12 if (t + 12) % 2 == slot else t + 13
    if a < vectors[number].get("present", 0) or a < vectors[number].get("bank_ready", 0):
        return False
    if number:
        u = done[number - 1]
        if a < u["accept"] + u["ii"] or a + latency < u["due"] + nt:
            return False
    if number >= 2 * num_cores and s < done[number - 2 * num_cores]["end"]:
        return False
    if number >= 4 * num_cores and t < done[number - 4 * num_cores]["end"]:
        return False
    if number >= num_cores:
        y = done[number - num_cores]
        if t < y["t"] + math.ceil(y["s1"] / 2):
            return False
    return True


def check_schedule(report):
    failures = []
    configs = 0
    for nt in range(1, 5):
        for modulation in range(4):
            for k in range(4, 13):
                cfg = {"nt": nt, "modulation": modulation, "k": k}
                ii = model.figures(nt, modulation, k)[1]
                for start in (0, 1):
                    vectors = [{"cfg": cfg, "present": start}] + [{"cfg": cfg}] * 99
                    accepted = [v["accept"] for v in model.schedule(vectors)]
                    gaps = set(np.diff(accepted).tolist())
                    if gaps != {ii}:
                        failures.append(f"{cfg} start {start}: gaps {sorted(gaps)}, II {ii}")
                configs += 1

    # mixed jobs, checked against the rule and for minimality
    rng = np.random.default_rng(16)
    checked = 0
    for num_cores in (8, 2, 1):
        for _ in range(20):
            vectors = []
            cycle = 0
            for _ in range(int(rng.integers(2, 6))):
                cfg = {"nt": int(rng.integers(1, 5)), "modulation": int(rng.integers(0, 4)),
                       "k": int(rng.integers(4, 13))}
                ready = cycle + int(rng.integers(0, 40))
                for _ in range(int(rng.integers(1, 40))):
                    item = {"cfg": cfg, "bank_ready": ready}
                    if rng.random() < 0.3:
                        cycle += int(rng.integers(0, 30))
                        item["present"] = cycle
                    vectors.append(item)
            done = model.schedule(vectors, num_cores)
            for number, item in enumerate(done):
                a = item["accept"]
                present = vectors[number].get("present")
                if present is None:
                    present = done[number - 1]["accept"] + 1 if number else 0
                    vectors[number] = dict(vectors[number], present=present)
                if not acceptance_holds(vectors, done, number, a, num_cores):
                    failures.append(f"vector {number} accepted at {a} breaks the rule")
                if a > present and acceptance_holds(vectors, done, number, a - 1, num_cores):
                    failures.append(f"vector {number} accepted at {a} could go at {a - 1}")
                if item["due"] != a + item["latency"]:
                    failures.append(f"vector {number} due cycle wrong")
                checked += 1
    report.append(f"schedule: {configs} configurations at II, {checked} mixed vectors checked")

    # The output buffer model: with tready high it gives the same acceptances and every beat
    # leaves at its due cycle. With tready low at 1x1 QPSK the fill stops at eight, and under
    # random tready it never passes eight and every beat leaves in order.
    rng = np.random.default_rng(17)
    sink_checked = 0
    for num_cores in (8, 2, 1):
        for _ in range(10):
            vectors = []
            cycle = 0
            for _ in range(int(rng.integers(2, 5))):
                cfg = {"nt": int(rng.integers(1, 5)), "modulation": int(rng.integers(0, 4)),
                       "k": int(rng.integers(4, 13))}
                ready = cycle + int(rng.integers(0, 40))
                for _ in range(int(rng.integers(1, 40))):
                    cycle += int(rng.integers(0, 4))
                    vectors.append({"cfg": cfg, "bank_ready": ready, "present": cycle})
            plain = model.schedule(vectors, num_cores, first_cycle=model.FIRST_ACCEPT_CYCLE)
            done, pops, largest = model.schedule_with_sink(vectors, [1] * (cycle + 4000),
                                                           num_cores)
            if [item["accept"] for item in done] != [item["accept"] for item in plain]:
                failures.append(f"{num_cores} cores: tready high changes the acceptances")
            if pops != [item["due"] for item in plain] or largest > 1:
                failures.append(f"{num_cores} cores: tready high, beats not at their due cycle")
            if any(item["free"] != item["accept"] + 5 for item in done):
                failures.append(f"{num_cores} cores: tready high, a bank FREE not at a + 5")
            ready = (rng.random(cycle + 40000) < 0.5).astype(int).tolist()
            done, pops, largest = model.schedule_with_sink(vectors, ready, num_cores)
            if len(done) != len(vectors) or len(pops) != len(vectors) or largest > 8:
                failures.append(f"{num_cores} cores: random tready, {len(done)} accepted, "
                                f"{len(pops)} beats, fill up to {largest}")
            if any(pop < item["accept"] + item["latency"] for pop, item in zip(pops, done)):
                failures.append(f"{num_cores} cores: random tready, a beat before its latency")
            sink_checked += len(vectors)
    qpsk = [{"cfg": {"nt": 1, "modulation": 0, "k": 4}, "present": 0}] * 60
    done, pops, largest = model.schedule_with_sink(qpsk, [0] * 300 + [1] * 600)
    if largest != 8 or len(pops) != 60 or pops[:8] != list(range(300, 308)):
        failures.append(f"1x1 QPSK into tready low: fill up to {largest}, beats {pops[:8]}")

    # No vector is accepted in cycle 0 after reset, even with its bank READY from cycle 0, so
    # the first acceptance moves to cycle 1 and the later ones keep II after it
    one = [{"cfg": {"nt": 1, "modulation": 0, "k": 4}, "present": 0}] * 4
    ii = model.figures(1, 0, 4)[1]
    want = [1 + ii * n for n in range(4)]
    for after_reset, first in ((True, want), (False, [ii * n for n in range(4)])):
        done, _, _ = model.schedule_with_sink(one, [1] * 400, after_reset=after_reset)
        if [item["accept"] for item in done] != first:
            failures.append(f"after_reset={after_reset}: accepted in "
                            f"{[item['accept'] for item in done]}, expected {first}")
    plain = model.schedule(one, first_cycle=model.FIRST_ACCEPT_CYCLE)
    if [item["accept"] for item in plain] != want:
        failures.append(f"schedule after reset: accepted in {[v['accept'] for v in plain]}")
    report.append(f"output buffer model: {sink_checked} vectors with tready high and random")

    # Condition 1 alone keeps vector v at least the II of the vectors y to v - 1 behind y, the
    # previous vector of its core. That is never less than condition 4 asks for, so condition 4
    # can never be the only one that fails.
    legal = [(nt, modulation, k) for nt in range(1, 5) for modulation in range(4)
             for k in range(4, 13)]
    for num_cores in range(1, 9):
        least_ii = min(model.figures(*cfg, num_cores)[1] for cfg in legal)
        for cfg in legal:
            _, ii, _, s1 = model.figures(*cfg, num_cores)
            if ii + (num_cores - 1) * least_ii < cfg[0] - 1 + (s1 + 1) // 2:
                failures.append(f"{num_cores} cores, {cfg}: condition 4 can hold alone")
    return failures[:10]


def check_channel_timing(report):
    failures = []

    def beats(cycles, subcarriers, lasts):
        return [{"cycle": c, "subcarrier": s, "last": l}
                for c, s, l in zip(cycles, subcarriers, lasts)]

    two_rows = {"nr": 2}
    cases = [
        # last row in cycle 1000: matrix taken in 1008, marker in 1024, READY from 1114
        (beats([999, 1000], [5, 5], [False, True]), [two_rows], [1114]),
        # tlast cuts the matrix short, so only the marker goes through
        (beats([1000], [5], [True]), [two_rows], [1098]),
        # a subcarrier change drops the partial matrix and starts a new one at that beat
        (beats([0, 1, 2], [3, 4, 4], [False, False, True]), [two_rows], [122]),
        # rows faster than the QR unit queue up 16 cycles apart, across jobs
        (beats(range(6), [1, 1, 2, 2, 3, 3], [False, False, False, True, False, True]),
         [two_rows, two_rows], [138, 170]),
        # a job whose tlast was not seen has no READY
        (beats([0, 1], [1, 1], [False, True]) + beats([40], [2], [False]),
         [two_rows, two_rows], [122, None]),
    ]
    for beat_list, cfgs, expected in cases:
        got = model.bank_ready_cycles(beat_list, cfgs)
        if got != expected:
            failures.append(f"{[b['cycle'] for b in beat_list]}: READY {got}, expected {expected}")

    # one-row matrices: tready drops for a cycle after each, then until the item before is taken
    one_row = {"nr": 1}
    presented = [{"present": c, "subcarrier": s, "last": l} for c, s, l in
                 [(0, 1, False), (1, 2, True), (3, 1, True), (50, 1, True), (51, 1, True)]]
    handshakes = [
        # job 2 waits for the bank that job 0 frees
        ([105, None, None, None], False, [0, 2, 49, 105]),
        # job 2 waits for the marker of job 1, and job 3 cannot be predicted while the bank of
        # job 1 has no FREE cycle
        ([45, None, None, None], False, [0, 2, 49, 81]),
        # after reset the beat presented in cycle 0 is taken in cycle 1, and the drop of tready
        # after its matrix moves with it
        ([105, None, None, None], True, [1, 3, 49, 105]),
    ]
    for free_cycles, after_reset, expected in handshakes:
        got = model.channel_handshakes(presented, [one_row] * 4, free_cycles, after_reset)
        if got != expected:
            failures.append(f"channel handshakes {got}, expected {expected}")

    # a beat offered in reset is recorded as presented in cycle 0 and is taken in cycle 1
    got = model.channel_handshakes([{"present": 0, "subcarrier": 1, "last": True}], [one_row],
                                   [None])
    if got != [1]:
        failures.append(f"first beat after reset taken in cycle {got}, expected [1]")
    report.append(f"channel timing: {len(cases) + len(handshakes)} cases")
    return failures


def check_timing_table(report):
    path = ROOT / "doc" / "timing_table.rst"
    lines = path.read_text().splitlines()
    borders = [n for n, line in enumerate(lines) if line.startswith("===")]
    if len(borders) != 3:
        return [f"timing table has {len(borders)} border lines, expected 3"]
    failures = []
    rows = 0
    pattern = re.compile(r"^(\d)\s+(\S+)\s+(\d+)\s+(\d+)\s+(\d+)\s+(\d+)\s*$")
    for line in lines[borders[1] + 1:borders[2]]:
        match = pattern.match(line)
        if not match or match.group(2) not in MOD_NAMES:
            failures.append(f"unparsed timing table line: {line!r}")
            continue
        nt, name, k, p, ii, latency = match.groups()
        got = model.figures(int(nt), MOD_NAMES.index(name), int(k))[:3]
        if got != (int(p), int(ii), int(latency)):
            failures.append(f"{line.strip()}: model gives {got}")
        rows += 1
    if rows != 144:
        failures.append(f"timing table has {rows} rows, expected 144")
    if model.figures(4, 3, 10)[:3] != (70, 9, 182):
        failures.append("4x4 256-QAM K = 10 is not P 70, II 9, L 182")
    report.append(f"timing table: {rows} rows compared")
    return failures[:10]


# Channel store entry

def check_pack(report):
    rng = np.random.default_rng(17)
    failures = []
    for _ in range(200):
        entry = {
            "qh": [[(int(rng.integers(-8192, 8192)), int(rng.integers(-8192, 8192)))
                    for _ in range(4)] for _ in range(4)],
            "r": [int(rng.integers(-32768, 32768)) for _ in range(16)],
            "perm": [int(rng.integers(0, 4)) for _ in range(4)],
            "inv_nv": int(rng.integers(0, 1 << 16)),
            "beta": int(rng.integers(0, 1 << 24)),
        }
        word = model.pack_entry(entry)
        back = model.unpack_entry(word)
        if any(back[key] != entry[key] for key in entry):
            failures.append("pack and unpack do not round trip")
        top = model.ENTRY_BITS
        fields = [
            (word >> (top - 24), entry["beta"]),
            ((word >> (top - 40)) & 0xFFFF, entry["inv_nv"]),
            ((word >> (top - 42)) & 3, entry["perm"][3]),
            ((word >> (top - 48)) & 3, entry["perm"][0]),
            ((word >> (top - 64)) & 0xFFFF, entry["r"][15] & 0xFFFF),
            ((word >> 448) & 0xFFFF, entry["r"][0] & 0xFFFF),
            ((word >> 420) & 0x3FFF, entry["qh"][3][3][0] & 0x3FFF),
            ((word >> 434) & 0x3FFF, entry["qh"][3][3][1] & 0x3FFF),
            ((word >> 28) & 0x3FFF, entry["qh"][0][1][0] & 0x3FFF),
            (word & 0x3FFF, entry["qh"][0][0][0] & 0x3FFF),
        ]
        if any(got != expected for got, expected in fields):
            failures.append("a field is not at its place in the entry")
        if word >> top:
            failures.append("entry wider than ENTRY_BITS")
    report.append(f"entry: {model.ENTRY_BITS} bits, 200 random entries round trip")
    return sorted(set(failures))


# Generated case files

def decode_complex(word, index):
    field = (word >> (24 * index)) & 0xFFFFFF
    return model.to_signed(field, 12), model.to_signed(field >> 12, 12)


def decode_cfg(word):
    return {"nt": word & 7, "nr": (word >> 4) & 7, "modulation": (word >> 8) & 3,
            "k": (word >> 12) & 15, "llr_shift": (word >> 16) & 15, "llr_clip": (word >> 24) & 127}


def replay(folder):
    """Runs the model from the written beats only, as a testbench reads them."""
    # Entries that no write reaches keep the reset value of the interface document
    table = {index: decode_cfg(0x7F00_4011) for index in range(16)}
    for line in (folder / "apb.txt").read_text().splitlines():
        _, address, data = line.split()
        table[(int(address, 16) - 0x100) // 16] = decode_cfg(int(data, 16))
    jobs = []
    start = True
    rows = []
    for line in (folder / "chan.txt").read_text().splitlines():
        data, user, last = line.split()
        data, user = int(data, 16), int(user, 16)
        if start:
            jobs.append({"cfg": table[user >> 10], "store": {}})
            start = False
        cfg = jobs[-1]["cfg"]
        rows.append(data)
        if len(rows) == cfg["nr"]:
            h = [[decode_complex(row, j) for j in range(cfg["nt"])] for row in rows]
            nv = (rows[0] >> 96) & 0xFFFF
            jobs[-1]["store"][user & 0x3FF] = model.qr_fixed(h, nv, cfg["modulation"],
                                                             cfg["nt"], cfg["nr"])
            rows = []
        if last == "1":
            start = True
    expected = []
    job = 0
    for line in (folder / "vec.txt").read_text().splitlines():
        data, user, last = line.split()
        data, subcarrier = int(data, 16), int(user, 16)
        cfg = jobs[job]["cfg"]
        y = [decode_complex(data, i) for i in range(cfg["nr"])]
        entry = jobs[job]["store"].get(subcarrier)
        llr, error = model.detect_vector(entry, entry is not None, y, cfg)
        beat = sum((v & 0xFF) << (8 * lane) for lane, v in enumerate(llr))
        latency = model.figures(cfg["nt"], cfg["modulation"], cfg["k"])[2]
        expected.append(f"{beat:064x} {error << 10 | subcarrier:03x} {last} {latency}")
        if last == "1":
            job += 1
    return expected


def check_gen_case(report):
    failures = []
    work = ROOT / "build" / "model" / "selfcheck"
    formats = {"apb.txt": r"W [0-9a-f]{3} [0-9a-f]{8}",
               "chan.txt": r"[0-9a-f]{32} [0-9a-f]{4} [01]",
               "vec.txt": r"[0-9a-f]{32} [0-9a-f]{3} [01]",
               "llr.txt": r"[0-9a-f]{64} [0-9a-f]{3} [01] \d+"}
    cases = sorted((ROOT / "dv" / "tests" / "cases").glob("*.json"))
    if not cases:
        return ["no case files found"]
    for case_file in cases:
        folder = work / case_file.stem
        shutil.rmtree(folder, ignore_errors=True)
        meta = gen_case.generate(json.loads(case_file.read_text()), folder)
        for name, pattern in formats.items():
            lines = (folder / name).read_text().splitlines()
            bad = [line for line in lines if not re.fullmatch(pattern, line)]
            if bad:
                failures.append(f"{case_file.name} {name}: bad line {bad[0]!r}")
        counts = {"chan.txt": meta["channel_beats"], "vec.txt": meta["vector_beats"],
                  "llr.txt": meta["llr_beats"]}
        for name, count in counts.items():
            if len((folder / name).read_text().splitlines()) != count:
                failures.append(f"{case_file.name} {name}: line count differs from meta.json")
        llr_lines = (folder / "llr.txt").read_text().splitlines()
        if replay(folder) != llr_lines:
            failures.append(f"{case_file.name}: replay from the beats differs from llr.txt")
        errors = sum(line.split()[1] >= "400" for line in llr_lines)
        unloaded = sum(not vector["loaded"] for vector in meta["vectors"])
        if errors != unloaded:
            failures.append(f"{case_file.name}: {errors} error beats, {unloaded} unloaded vectors")
    report.append(f"case files: {len(cases)} generated and replayed from their beats")
    return failures[:10]


# Accuracy figures, printed only

def accuracy(report):
    rng = np.random.default_rng(18)
    cfg = {"nt": 2, "nr": 2, "modulation": 1, "k": 12, "llr_shift": 0, "llr_clip": 127}
    snr = 20
    nv_int = int(np.floor(2 * 0.25 / 10 ** (snr / 10) * (1 << 14) + 0.5))
    agree_vectors = 0
    bit_diff = 0
    ml_errors = 0
    fixed_errors = 0
    count = 2000
    width = 2 * 2 * 2
    for _ in range(count):
        h_int = random_channel(rng, 2, 2)
        h = ref.to_complex(h_int, 8)
        y_int, sent = gen_case.make_vector(rng, np.array(h_int), nv_int, cfg)
        y = ref.to_complex(y_int, 8)
        entry = model.qr_fixed(h_int, nv_int, 1, 2, 2)
        llr, _ = model.detect_vector(entry, True, y_int, cfg)
        fixed_bits = ref.llr_hard(llr, 2, 1)
        ml_bits = ref.gray_bits(ref.ml_hard(y, h, 1), 1)
        sent_bits = ref.gray_bits(sent, 1)
        bit_diff += ref.bit_errors(fixed_bits, ml_bits)
        agree_vectors += ref.bit_errors(fixed_bits, ml_bits) == 0
        ml_errors += ref.bit_errors(ml_bits, sent_bits)
        fixed_errors += ref.bit_errors(fixed_bits, sent_bits)
    report.append(f"2x2 16-QAM {snr} dB K=12, {count} vectors: hard decisions equal to ML in "
                  f"{agree_vectors / count:.4f} of vectors, bit disagreement "
                  f"{bit_diff / (count * width):.2e}, BER ML {ml_errors / (count * width):.2e}, "
                  f"fixed {fixed_errors / (count * width):.2e}")

    for modulation, snr in ((0, 8), (1, 16), (2, 22), (3, 28)):
        cfg = {"nt": 4, "nr": 4, "modulation": modulation, "k": 10, "llr_shift": 0,
               "llr_clip": 127}
        nv_int = int(np.floor(4 * 0.25 / 10 ** (snr / 10) * (1 << 14) + 0.5))
        nv = nv_int / (1 << 14)
        count = 150
        fixed_errors = 0
        float_errors = 0
        bits = 0
        for _ in range(count):
            h_int = random_channel(rng, 4, 4)
            h = ref.to_complex(h_int, 8)
            y_int, sent = gen_case.make_vector(rng, np.array(h_int), nv_int, cfg)
            y = ref.to_complex(y_int, 8)
            llr, _ = model.detect_vector(model.qr_fixed(h_int, nv_int, modulation, 4, 4), True,
                                         y_int, cfg)
            sent_bits = ref.gray_bits(sent, modulation)
            fixed_errors += ref.bit_errors(ref.llr_hard(llr, 4, modulation), sent_bits)
            float_bits = ref.gray_bits(ref.kbest_hard(y, h, nv, modulation, 10), modulation)
            float_errors += ref.bit_errors(float_bits, sent_bits)
            bits += len(sent_bits)
        report.append(f"4x4 {MOD_NAMES[modulation]} {snr} dB K=10, {count} vectors: BER fixed "
                      f"{fixed_errors / bits:.2e}, floating K-best {float_errors / bits:.2e}")
    return []


CHECKS = {
    "rsqrt": check_rsqrt,
    "qr_bound": check_qr_bound,
    "child_order": check_child_order,
    "search_llrs": check_search_and_llrs,
    "bias": check_bias,
    "schedule": check_schedule,
    "channel_timing": check_channel_timing,
    "timing_table": check_timing_table,
    "pack": check_pack,
    "gen_case": check_gen_case,
    "accuracy": accuracy,
}


def main():
    names = sys.argv[1:] or list(CHECKS)
    failed = []
    for name in names:
        report = []
        begin = time.time()
        try:
            failures = CHECKS[name](report)
        except Exception:
            failures = ["crashed:\n" + traceback.format_exc()]
        status = "FAIL" if failures else "PASS"
        if name == "accuracy" and not failures:
            status = "INFO"
        print(f"{status} {name} ({time.time() - begin:.1f} s)")
        for line in report:
            print(f"    {line}")
        for line in failures:
            print(f"    failure: {line}")
        if failures:
            failed.append(name)
    print(f"{len(names) - len(failed)} of {len(names)} checks passed"
          + (f", failed: {' '.join(failed)}" if failed else ""))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

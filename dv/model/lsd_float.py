"""Floating-point references for the Llandeilo-SD model."""

import itertools
import math
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import lsd_model as model  # noqa: E402

R_BOUND = 2.0 ** -8
QH_BOUND = 2.0 ** -9


def amplitude(modulation):
    m = model.points(modulation)
    return math.sqrt(3.0 / (2.0 * (m * m - 1)))


def to_complex(values, fraction):
    array = np.asarray(values, dtype=float)
    return (array[..., 0] + 1j * array[..., 1]) / (1 << fraction)


# Sorted MMSE QR

def extended(h, nv):
    nr, nt = h.shape
    return np.vstack([h, math.sqrt(nv) * np.eye(nt)])


def sorted_qr(h, nv):
    """QR of [H; sigma I] with the smallest remaining column norm picked first."""
    a = extended(h, nv).astype(complex)
    remaining = list(range(a.shape[1]))
    perm = []
    while remaining:
        norms = [np.vdot(a[:, j], a[:, j]).real for j in remaining]
        p = remaining[int(np.argmin(norms))]
        remaining.remove(p)
        perm.append(p)
        length = math.sqrt(np.vdot(a[:, p], a[:, p]).real)
        if length == 0:
            continue
        q = a[:, p] / length
        for j in remaining:
            a[:, j] -= np.vdot(q, a[:, j]) * q
    q, r = qr_permuted(h, nv, perm)
    return q, r, perm


def qr_permuted(h, nv, perm):
    """numpy.linalg.qr of the extended matrix with columns in the given order."""
    q, r = np.linalg.qr(extended(h, nv)[:, perm])
    signs = np.sign(np.diag(r).real)
    signs[signs == 0] = 1
    return q * signs, r * signs[:, None]


def qr_bound_check(h_int, nv_int, modulation, nt, nr):
    """Largest errors of qr_fixed against the floating QR, in real units."""
    fixed = model.qr_fixed(h_int, nv_int, modulation, nt, nr)
    perm = fixed["perm"][:nt]
    h = to_complex(h_int, 8)
    q, r = qr_permuted(h, nv_int / (1 << 14), perm)
    scale = amplitude(modulation)
    r_fixed = model.r_matrix(fixed["r"])
    r_error = 0.0
    for k in range(nt):
        for c in range(k, nt):
            value = complex(r_fixed[k][c][0], r_fixed[k][c][1]) / (1 << 11)
            r_error = max(r_error, abs(value.real - (scale * r[k, c]).real),
                          abs(value.imag - (scale * r[k, c]).imag))
    qh_error = 0.0
    for k in range(nt):
        for i in range(nr):
            value = complex(*fixed["qh"][k][i]) / (1 << 12)
            expected = np.conj(q[i, k])
            qh_error = max(qh_error, abs(value.real - expected.real),
                           abs(value.imag - expected.imag))
    return r_error, qh_error


# Real-valued tree

def real_system(r, z):
    nt = r.shape[0]
    rr = np.zeros((2 * nt, 2 * nt))
    zr = np.zeros(2 * nt)
    for k in range(nt):
        zr[2 * k] = z[k].real
        zr[2 * k + 1] = z[k].imag
        for j in range(k, nt):
            rr[2 * k, 2 * j] = r[k, j].real
            rr[2 * k, 2 * j + 1] = -r[k, j].imag
            rr[2 * k + 1, 2 * j] = r[k, j].imag
            rr[2 * k + 1, 2 * j + 1] = r[k, j].real
    return rr, zr


def kbest(y, h, nv, modulation, k):
    """Floating K-best with every child expanded; returns (PAM indices, unbiased metrics)."""
    nt = h.shape[1]
    m = model.points(modulation)
    scale = amplitude(modulation)
    q, r, perm = sorted_qr(h, nv)
    nr = h.shape[0]
    z = q[:nr].conj().T @ y
    rr, zr = real_system(r * scale, z)
    depth = 2 * nt
    levels = np.arange(m)
    values = 2 * levels - (m - 1)
    paths = np.zeros((1, 0), dtype=int)
    peds = np.zeros(1)
    for level in range(1, depth + 1):
        u = depth - level
        known = paths.shape[1]
        interference = np.zeros(len(peds))
        for column in range(known):
            interference += rr[u, depth - 1 - column] * (2 * paths[:, column] - (m - 1))
        residual = zr[u] - interference[:, None] - rr[u, u] * values[None, :]
        child_peds = (peds[:, None] + residual ** 2).ravel()
        child_paths = np.hstack([np.repeat(paths, m, axis=0),
                                 np.tile(levels, len(peds))[:, None]])
        keep = np.argsort(child_peds, kind="stable")[:min(k, len(child_peds))]
        peds = child_peds[keep]
        paths = child_paths[keep]

    # paths hold rows depth-1 down to 0, map back to original streams
    indices = np.zeros((len(peds), nt, 2), dtype=int)
    for column in range(depth):
        u = depth - 1 - column
        indices[:, perm[u // 2], u % 2] = paths[:, column]
    symbols = 2 * indices - (m - 1)
    metrics = peds - nv * scale ** 2 * (symbols ** 2).sum(axis=(1, 2))
    return indices, metrics


def kbest_hard(y, h, nv, modulation, k):
    indices, metrics = kbest(y, h, nv, modulation, k)
    return indices[int(np.argmin(metrics))]


# Exhaustive ML

def ml_hard(y, h, modulation):
    nt = h.shape[1]
    m = model.points(modulation)
    scale = amplitude(modulation)
    grid = np.array(list(itertools.product(range(m), repeat=2 * nt)))
    indices = grid.reshape(-1, nt, 2)
    x = ((2 * indices - (m - 1)) * scale) @ np.array([1, 1j])
    distance = np.abs(y[None, :] - x @ h.T) ** 2
    return indices[int(np.argmin(distance.sum(axis=1)))]


# Bits

def gray_bits(indices, modulation):
    """Bits per stream in LLR lane order: I dimension then Q, most significant first."""
    width = model.bits_per_dim(modulation)
    out = []
    for stream in np.asarray(indices).reshape(-1, 2):
        for x in stream:
            g = int(x) ^ (int(x) >> 1)
            out.extend((g >> (width - 1 - q)) & 1 for q in range(width))
    return np.array(out, dtype=int)


def llr_hard(llr, nt, modulation):
    width = model.bits_per_dim(modulation)
    return np.array([1 if llr[8 * t + q] < 0 else 0
                     for t in range(nt) for q in range(2 * width)], dtype=int)


def bit_errors(a, b):
    return int(np.count_nonzero(np.asarray(a) != np.asarray(b)))

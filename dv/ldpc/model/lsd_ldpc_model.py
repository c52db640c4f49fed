"""Bit-true model of the LDPC decoder's arithmetic, layered normalized min-sum."""

from dataclasses import dataclass, field
from functools import lru_cache

import numpy as np

from lsd_ldpc_codes import CODES

LLR_MAX = 127
APP_MAX = 511
MAG_MAX = 255
LIMIT_MAX = 15


@dataclass
class Table:
    index: int
    name: str
    n: int
    k: int
    z: int
    layers: list
    bits: list = field(default_factory=list)


@dataclass
class DecodeResult:
    bits: np.ndarray
    criterion: bool
    iterations: int
    criteria: list
    app: np.ndarray


@dataclass
class BatchResult:
    bits: np.ndarray
    criterion: np.ndarray
    iterations: np.ndarray
    criteria: np.ndarray
    app: np.ndarray

    def __len__(self):
        return len(self.iterations)

    def __getitem__(self, index):
        iterations = int(self.iterations[index])
        return DecodeResult(bits=self.bits[index].copy(), criterion=bool(self.criterion[index]),
                            iterations=iterations,
                            criteria=[bool(c) for c in self.criteria[index, :iterations]],
                            app=self.app[index].copy())


def code_index(code):
    if isinstance(code, dict):
        return next(i for i, c in enumerate(CODES) if c["name"] == code["name"])
    if isinstance(code, Table):
        return code.index
    index = int(code)
    if not 0 <= index < len(CODES):
        raise ValueError(f"no code {code}")
    return index


@lru_cache(maxsize=None)
def _table(index):
    code = CODES[index]
    z = code["z"]
    rows = np.arange(z)
    layers = [list(layer) for layer in code["layers"]]

    # Codeword bit of every circulant and row, shape (weight, Z)
    bits = [np.array([z * column + (rows + shift) % z for column, shift in layer]) for layer in layers]
    return Table(index=index, name=code["name"], n=code["n"], k=code["k"], z=z, layers=layers, bits=bits)


def table(code):
    if isinstance(code, Table):
        return code
    return _table(code_index(code))


def with_layers(code, layers):
    """Returns the table of a code with its circulants in another order within each layer."""
    base = table(code)
    if len(layers) != len(base.layers) or any(
            sorted(new) != sorted(old) for new, old in zip(layers, base.layers)):
        raise ValueError("not a reordering of the code's layers")
    rows = np.arange(base.z)
    bits = [np.array([base.z * column + (rows + shift) % base.z for column, shift in layer])
            for layer in layers]
    return Table(index=base.index, name=base.name, n=base.n, k=base.k, z=base.z,
                 layers=[list(layer) for layer in layers], bits=bits)


def sat(x, limit=APP_MAX):
    return np.clip(x, -limit, limit)


def scale(magnitude):
    return (3 * magnitude + 2) >> 2


def _check_llrs(llr, n):
    llr = np.asarray(llr)
    if llr.shape[-1] != n:
        raise ValueError(f"expected {n} LLRs, got {llr.shape[-1]}")
    if llr.size and (llr.min() < -LLR_MAX - 1 or llr.max() > LLR_MAX):
        raise ValueError("channel LLR outside 8 bits")
    return np.maximum(llr.astype(np.int32), -LLR_MAX)


def _check_limit(limit):
    if not 1 <= int(limit) <= LIMIT_MAX:
        raise ValueError(f"iteration limit {limit} outside 1 to {LIMIT_MAX}")
    return int(limit)


def decode(code, llr, limit, early_stop=True):
    """Decodes one codeword from its n channel LLRs, row by row of the check-node records."""
    info = table(code)
    limit = _check_limit(limit)
    app = _check_llrs(llr, info.n).copy()
    z = info.z

    # Per layer: scale(min1), scale(min2), index, sign product, and the sign of every Q
    records = [None] * len(info.layers)
    criteria = []
    for _ in range(limit):
        parity_failed = False
        changed = False
        for number, layer in enumerate(info.layers):
            bits = info.bits[number]
            record = records[number]

            # Read phase, one circulant at a time
            min1 = np.full(z, MAG_MAX + 1, dtype=np.int32)
            min2 = np.full(z, MAG_MAX + 1, dtype=np.int32)
            index = np.zeros(z, dtype=np.int32)
            product = np.zeros(z, dtype=bool)
            parity = np.zeros(z, dtype=bool)
            reads = []
            for j in range(len(layer)):
                read = app[bits[j]]
                if record is None:
                    r_old = 0
                else:
                    magnitude = np.where(record["index"] == j, record["min2"], record["min1"])
                    r_old = np.where(record["product"] ^ record["signs"][j], -magnitude, magnitude)
                q = sat(read - r_old)
                magnitude = np.minimum(np.abs(q), MAG_MAX)
                sign = q < 0
                parity ^= read < 0
                product ^= sign
                smaller = magnitude < min1
                min2 = np.where(smaller, min1, np.minimum(min2, magnitude))
                index = np.where(smaller, j, index)
                min1 = np.where(smaller, magnitude, min1)
                reads.append((read, q, sign))

            # Write phase
            record = {"min1": scale(min1), "min2": scale(min2), "index": index, "product": product,
                      "signs": [sign for _, _, sign in reads]}
            for j, (read, q, sign) in enumerate(reads):
                magnitude = np.where(index == j, record["min2"], record["min1"])
                r_new = np.where(product ^ sign, -magnitude, magnitude)
                value = sat(q + r_new)
                changed |= bool(np.any((value < 0) != (read < 0)))
                app[bits[j]] = value
            records[number] = record
            parity_failed |= bool(parity.any())

        criteria.append(not parity_failed and not changed)
        if early_stop and criteria[-1]:
            break

    return DecodeResult(bits=(app < 0).astype(np.uint8), criterion=criteria[-1],
                        iterations=len(criteria), criteria=criteria, app=app)


def _layer_batch(app, messages, bits):
    """Runs one layer on every codeword of app in place, returns parity and sign-change flags."""
    width, z = bits.shape
    flat = bits.ravel()
    read = app[:, flat].reshape(-1, width, z)
    q = sat(read - messages)
    magnitude = np.minimum(np.abs(q), MAG_MAX)
    sign = q < 0

    # Two minima, first position of the smallest
    index = magnitude.argmin(axis=1)
    min1 = np.take_along_axis(magnitude, index[:, None, :], axis=1)
    others = np.where(np.arange(width)[None, :, None] == index[:, None, :], MAG_MAX + 1, magnitude)
    min2 = others.min(axis=1, keepdims=True)
    product = (sign.sum(axis=1, keepdims=True) & 1).astype(bool)

    magnitude_new = np.where(np.arange(width)[None, :, None] == index[:, None, :], scale(min2), scale(min1))
    r_new = np.where(product ^ sign, -magnitude_new, magnitude_new).astype(messages.dtype)
    value = sat(q + r_new)
    parity = ((read < 0).sum(axis=1) & 1).any(axis=1)
    changed = ((value < 0) != (read < 0)).reshape(len(app), -1).any(axis=1)
    app[:, flat] = value.reshape(len(app), -1)
    messages[...] = r_new
    return parity, changed


def decode_batch(code, llrs, limit, early_stop=True):
    """Decodes a batch of codewords, shape (B, n), with the arithmetic of decode."""
    info = table(code)
    limit = _check_limit(limit)
    app = _check_llrs(np.atleast_2d(llrs), info.n).astype(np.int16)
    count = len(app)
    messages = [np.zeros((count, len(layer), info.z), dtype=np.int16) for layer in info.layers]
    criteria = np.zeros((count, limit), dtype=bool)
    iterations = np.zeros(count, dtype=np.int32)
    active = np.arange(count)

    for iteration in range(limit):
        if not len(active):
            break
        whole = len(active) == count
        app_active = app if whole else app[active]
        failed = np.zeros(len(active), dtype=bool)
        for number, bits in enumerate(info.bits):
            layer_messages = messages[number] if whole else messages[number][active]
            parity, changed = _layer_batch(app_active, layer_messages, bits)
            failed |= parity | changed
            if not whole:
                messages[number][active] = layer_messages
        if not whole:
            app[active] = app_active

        criteria[active, iteration] = ~failed
        iterations[active] = iteration + 1
        if early_stop:
            active = active[failed]

    last = criteria[np.arange(count), iterations - 1]
    return BatchResult(bits=(app < 0).astype(np.uint8), criterion=last, iterations=iterations,
                       criteria=criteria, app=app.astype(np.int32))


def channel_llrs(code, received, shorten, puncture, repeat):
    """Builds the n channel LLRs of a codeword from its T + repeat received LLRs."""
    info = table(code)
    n, k = info.n, info.k
    if not (0 <= shorten < k and 0 <= puncture <= n - k and repeat >= 0):
        raise ValueError("counts do not fit the code")
    sent = n - shorten - puncture
    received = np.asarray(received)
    if len(received) != sent + repeat:
        raise ValueError(f"expected {sent + repeat} LLRs, got {len(received)}")
    if received.size and (received.min() < -LLR_MAX - 1 or received.max() > LLR_MAX):
        raise ValueError("received LLR outside 8 bits")
    received = np.maximum(received.astype(np.int32), -LLR_MAX)

    # Codeword bit of every transmitted bit
    position = np.arange(sent)
    position[k - shorten:] += shorten

    llr = np.zeros(n, dtype=np.int32)
    llr[k - shorten:k] = LLR_MAX
    llr[position] = received[:sent]

    # Repetition, one pass of the transmitted word at a time, in arrival order
    for start in range(0, repeat, sent):
        extra = received[sent + start:sent + min(start + sent, repeat)]
        target = position[:len(extra)]
        llr[target] = np.clip(llr[target] + extra, -LLR_MAX, LLR_MAX)
    return llr

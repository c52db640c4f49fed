"""Systematic encoder and per-codeword rate matching of the IEEE 802.11 LDPC codes."""
import numpy as np

from lsd_ldpc_codes import CODES


def encode(code_index, info_bits):
    """Returns the codeword, information bits first, then parity bits."""
    code = CODES[code_index]
    z = code["z"]
    base = code["base"]
    rows = len(base)
    info_columns = len(base[0]) - rows
    info = np.asarray(info_bits, dtype=np.uint8).reshape(info_columns, z)

    # Syndrome of the information part, one row of Z bits per block row
    syndrome = np.zeros((rows, z), dtype=np.uint8)
    for row, shifts in enumerate(base):
        for column in range(info_columns):
            if shifts[column] >= 0:
                syndrome[row] ^= np.roll(info[column], -shifts[column])

    # The staircase and the two equal outer shifts cancel in the sum of all block rows, which
    # leaves the first parity block equal to the summed syndrome
    parity = np.zeros((rows, z), dtype=np.uint8)
    parity[0] = np.bitwise_xor.reduce(syndrome, axis=0)

    # Staircase, one block row at a time
    for row in range(rows - 1):
        value = syndrome[row].copy()
        shift = base[row][info_columns]
        if shift >= 0:
            value ^= np.roll(parity[0], -shift)
        if row > 0:
            value ^= parity[row]
        parity[row + 1] = value
    return np.concatenate([info.ravel(), parity.ravel()])


def transmit(code_index, info_bits, shorten, puncture, repeat):
    """Returns the transmitted bits of one codeword of k - shorten information bits, shortened,
    punctured and repeated as in IEEE Std 802.11-2020, 19.3.11.7.5 (LDPC PPDU encoding process)."""
    code = CODES[code_index]
    n, k = code["n"], code["k"]
    info = np.asarray(info_bits, dtype=np.uint8)
    if not (0 <= shorten <= k and 0 <= puncture <= n - k and repeat >= 0 and len(info) == k - shorten):
        raise ValueError("counts do not fit the code")

    # Shortened bits are zero in the encoder and left out of the sent word
    word = encode(code_index, np.concatenate([info, np.zeros(shorten, dtype=np.uint8)]))
    sent = np.concatenate([word[:k - shorten], word[k:n - puncture]])
    if repeat and not len(sent):
        raise ValueError("nothing to repeat")

    # Repeated bits restart at the first sent bit as often as needed
    return np.concatenate([sent, sent[np.arange(repeat) % max(len(sent), 1)]])


def split_count(total, codewords):
    """Returns the per-codeword base count and how many codewords take one more."""
    return divmod(total, codewords)


def codeword_counts(base, extra, index):
    """Returns the count of codeword index of a job."""
    return base + (index < extra)

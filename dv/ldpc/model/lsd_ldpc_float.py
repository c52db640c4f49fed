"""Floating-point references of the LDPC decoder and the BPSK channel of the accuracy runs."""

import numpy as np

import lsd_ldpc_model as model

SCALE = 0.75
SUM_PRODUCT_ITERATIONS = 50

# Channel LLRs are alpha * 2y / sigma^2, rounded and clipped to 8 bits
ALPHA = 6.0


def bpsk_awgn(rng, bits, ebn0_db, rate):
    """Returns the received samples of BPSK bits (0 sent as +1) and the noise deviation."""
    sigma = np.sqrt(1.0 / (2.0 * rate * 10.0 ** (ebn0_db / 10.0)))
    bits = np.asarray(bits)
    return 1.0 - 2.0 * bits + sigma * rng.standard_normal(bits.shape), sigma


def float_llrs(received, sigma):
    return 2.0 * np.asarray(received) / sigma ** 2


def quantize(llrs, alpha=ALPHA):
    return np.clip(np.rint(alpha * np.asarray(llrs)), -model.LLR_MAX, model.LLR_MAX).astype(np.int32)


def _result(app, criteria, iterations):
    count = len(app)
    last = criteria[np.arange(count), iterations - 1]
    return model.BatchResult(bits=(app < 0).astype(np.uint8), criterion=last, iterations=iterations,
                             criteria=criteria, app=app)


def min_sum(code, llrs, limit, early_stop=True, scale=SCALE):
    """Layered normalized min-sum in floating point, with the schedule and criterion of the RTL."""
    info = model.table(code)
    app = np.atleast_2d(np.asarray(llrs, dtype=np.float64)).copy()
    count = len(app)
    messages = [np.zeros((count, len(layer), info.z)) for layer in info.layers]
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
            width, z = bits.shape
            flat = bits.ravel()
            layer_messages = messages[number] if whole else messages[number][active]
            read = app_active[:, flat].reshape(-1, width, z)
            q = read - layer_messages
            magnitude = np.abs(q)
            sign = q < 0

            index = magnitude.argmin(axis=1)
            own = np.arange(width)[None, :, None] == index[:, None, :]
            min1 = magnitude.min(axis=1, keepdims=True)
            min2 = np.where(own, np.inf, magnitude).min(axis=1, keepdims=True)
            product = (sign.sum(axis=1, keepdims=True) & 1).astype(bool)
            r_new = scale * np.where(own, min2, min1) * np.where(product ^ sign, -1.0, 1.0)
            value = q + r_new

            failed |= ((read < 0).sum(axis=1) & 1).any(axis=1)
            failed |= ((value < 0) != (read < 0)).reshape(len(value), -1).any(axis=1)
            app_active[:, flat] = value.reshape(len(value), -1)
            if whole:
                messages[number][...] = r_new
            else:
                messages[number][active] = r_new
        if not whole:
            app[active] = app_active

        criteria[active, iteration] = ~failed
        iterations[active] = iteration + 1
        if early_stop:
            active = active[failed]
    return _result(app, criteria, iterations)


def _syndrome_failed(info, bits):
    failed = np.zeros(len(bits), dtype=bool)
    for layer_bits in info.bits:
        width, z = layer_bits.shape
        failed |= (bits[:, layer_bits.ravel()].reshape(-1, width, z).sum(axis=1) & 1).any(axis=1)
    return failed


def sum_product(code, llrs, iterations=SUM_PRODUCT_ITERATIONS, early_stop=True):
    """Flooding sum-product with the tanh rule. Stops on a zero syndrome when early_stop is set."""
    info = model.table(code)
    channel = np.atleast_2d(np.asarray(llrs, dtype=np.float64))
    count = len(channel)
    messages = [np.zeros((count, len(layer), info.z)) for layer in info.layers]
    total = channel.copy()
    criteria = np.zeros((count, iterations), dtype=bool)
    run = np.zeros(count, dtype=np.int32)
    active = np.arange(count)

    # Products of tanh are kept off +-1, so every message stays finite
    edge = 1.0 - 1e-15
    for iteration in range(iterations):
        if not len(active):
            break
        total_active = total[active]
        updated = channel[active].copy()
        for number, bits in enumerate(info.bits):
            width, z = bits.shape
            flat = bits.ravel()
            q = total_active[:, flat].reshape(-1, width, z) - messages[number][active]
            t = np.tanh(np.clip(q, -40.0, 40.0) / 2.0)
            ones = np.ones_like(t[:, :1])
            before = np.cumprod(np.concatenate([ones, t[:, :-1]], axis=1), axis=1)
            after = np.cumprod(np.concatenate([ones, t[:, :0:-1]], axis=1), axis=1)[:, ::-1]
            r_new = 2.0 * np.arctanh(np.clip(before * after, -edge, edge))
            messages[number][active] = r_new
            updated[:, flat] += r_new.reshape(len(r_new), -1)
        total[active] = updated

        passed = ~_syndrome_failed(info, (updated < 0).astype(np.uint8))
        criteria[active, iteration] = passed
        run[active] = iteration + 1
        if early_stop:
            active = active[~passed]
    return _result(total, criteria, run)

"""Bit-true transaction model of the Llandeilo-SD detector."""

import math

NUM_CORES = 8

A_Q = (46341, 20724, 10112, 5026)
A2_Q = (32768, 6554, 1560, 386)

PED_MAX = (1 << 38) - 1


# Integer helpers

def rnd(x, s):
    return (x + (1 << (s - 1))) >> s


def sat(x, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    return low if x < low else high if x > high else x


def usat(x, width):
    high = (1 << width) - 1
    return 0 if x < 0 else high if x > high else x


def to_signed(x, width):
    x &= (1 << width) - 1
    return x - (1 << width) if x >> (width - 1) else x


def points(modulation):
    return 2 << modulation


def bits_per_dim(modulation):
    return modulation + 1


def symbol(x, m):
    return 2 * x - (m - 1)


def child_count(modulation, level):
    m = points(modulation)
    return m if level < 2 else min(m, 4)


# Reciprocal square root

def rsqrt_table():
    return [math.floor(2 ** 15 / math.sqrt((i + 0.5) / 128) + 0.5) for i in range(32, 128)]


_TABLE = rsqrt_table()


def rsqrt(n):
    n = int(n)
    if n == 0:
        n = 1
    t = n.bit_length()
    s = (t + 1) // 2
    if 2 * s >= 16:
        u = n >> (2 * s - 16)
    else:
        u = n << (16 - 2 * s)
    y = _TABLE[(u >> 9) - 32]
    for _ in range(2):
        v = (y * y) >> 15
        c = 3 * (1 << 31) - u * v
        y = (y * c) >> 32
    return min(y, 1 << 16), s


def sqrt14(n, w, s):
    return rnd(n * w, 9 + s)


def scale16(a, w, s):
    return rnd(a * w, 5 + s)


# MMSE sorted QR

def _cmul(a, b):
    return (a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0])


def _norm(col):
    return sum(re * re + im * im for re, im in col) >> 12


OFF_DIAGONAL = ((0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3))


def qr_fixed(h, nv, modulation, nt, nr):
    # NumPy integers would overflow in the wide products, so everything is a Python int
    h = [[(int(h[i][j][0]), int(h[i][j][1])) for j in range(nt)] for i in range(nr)]
    nv = int(nv)

    # noise terms
    w, s = rsqrt(4 * nv)
    sigma = sat(sqrt14(4 * nv, w, s), 20)
    inv_nv = usat(rnd(w * w, 10 + 2 * s), 16)
    beta = usat(rnd(nv * A2_Q[modulation], 8), 24)

    # extended columns and norms
    cols = []
    norms = []
    for j in range(nt):
        col = [(0, 0)] * 8
        for i in range(nr):
            col[i] = (64 * h[i][j][0], 64 * h[i][j][1])
        col[4 + j] = (sigma, 0)
        cols.append(col)
        norms.append(_norm(col))

    # column steps
    remaining = list(range(nt))
    perm = []
    diag = []
    q_cols = []
    r_by_column = {}
    for k in range(nt):
        p = min(remaining, key=lambda j: (norms[j], j))
        remaining.remove(p)
        perm.append(p)
        w, s = rsqrt(norms[p])
        diag.append(sat(sqrt14(norms[p], w, s), 20))
        q = [(sat(scale16(re, w, s), 18), sat(scale16(im, w, s), 18)) for re, im in cols[p]]
        q_cols.append(q)
        for j in remaining:
            a = cols[j]
            r_re = sum(qi[0] * ai[0] + qi[1] * ai[1] for qi, ai in zip(q, a))
            r_im = sum(qi[0] * ai[1] - qi[1] * ai[0] for qi, ai in zip(q, a))
            r_val = (sat(rnd(r_re, 16), 20), sat(rnd(r_im, 16), 20))
            r_by_column[(k, j)] = r_val
            cols[j] = [(sat(ai[0] - rnd(prod[0], 16), 20), sat(ai[1] - rnd(prod[1], 16), 20))
                       for ai, prod in ((ai, _cmul(r_val, qi)) for ai, qi in zip(a, q))]
            norms[j] = _norm(cols[j])

    # unscaled R in sorted order
    pos = {p: k for k, p in enumerate(perm)}
    r_unscaled = [[(0, 0)] * 4 for _ in range(4)]
    for k in range(nt):
        r_unscaled[k][k] = (diag[k], 0)
    for (k, j), value in r_by_column.items():
        r_unscaled[k][pos[j]] = value

    # store
    a_q = A_Q[modulation]
    qh = [[(0, 0)] * 4 for _ in range(4)]
    for k in range(nt):
        for i in range(nr):
            re, im = q_cols[k][i]
            qh[k][i] = (sat(rnd(re, 4), 14), sat(-rnd(im, 4), 14))
    scaled = [[(sat(rnd(re * a_q, 19), 16), sat(rnd(im * a_q, 19), 16)) for re, im in row]
              for row in r_unscaled]
    r = [scaled[k][k][0] for k in range(4)]
    for k, c in OFF_DIAGONAL:
        r.extend(scaled[k][c])
    return {
        "qh": qh,
        "r": r,
        "perm": perm + [0] * (4 - nt),
        "inv_nv": inv_nv,
        "beta": beta,
        "r_unscaled": r_unscaled,
        "sigma": sigma,
        "q": q_cols,
    }


def r_matrix(r):
    """Complex 4x4 R' from the 16 stored values."""
    out = [[(0, 0)] * 4 for _ in range(4)]
    for k in range(4):
        out[k][k] = (r[k], 0)
    for index, (k, c) in enumerate(OFF_DIAGONAL):
        out[k][c] = (r[4 + 2 * index], r[5 + 2 * index])
    return out


# Channel store entry

QH_BITS = 28
R_BITS = 16
PERM_BITS = 2
INV_NV_BITS = 16
BETA_BITS = 24
QH_OFFSET = 0
R_OFFSET = QH_OFFSET + 16 * QH_BITS
PERM_OFFSET = R_OFFSET + 16 * R_BITS
INV_NV_OFFSET = PERM_OFFSET + 4 * PERM_BITS
BETA_OFFSET = INV_NV_OFFSET + INV_NV_BITS
ENTRY_BITS = BETA_OFFSET + BETA_BITS


def pack_entry(entry):
    word = 0
    for k in range(4):
        for i in range(4):
            re, im = entry["qh"][k][i]
            element = ((im & 0x3FFF) << 14) | (re & 0x3FFF)
            word |= element << (QH_OFFSET + QH_BITS * (4 * k + i))
    for index, value in enumerate(entry["r"]):
        word |= (value & 0xFFFF) << (R_OFFSET + R_BITS * index)
    for index, value in enumerate(entry["perm"]):
        word |= (value & 3) << (PERM_OFFSET + PERM_BITS * index)
    word |= (entry["inv_nv"] & 0xFFFF) << INV_NV_OFFSET
    word |= (entry["beta"] & 0xFFFFFF) << BETA_OFFSET
    return word


def unpack_entry(word):
    qh = [[(0, 0)] * 4 for _ in range(4)]
    for k in range(4):
        for i in range(4):
            element = word >> (QH_OFFSET + QH_BITS * (4 * k + i))
            qh[k][i] = (to_signed(element, 14), to_signed(element >> 14, 14))
    r = [to_signed(word >> (R_OFFSET + R_BITS * index), 16) for index in range(16)]
    perm = [(word >> (PERM_OFFSET + PERM_BITS * index)) & 3 for index in range(4)]
    return {
        "qh": qh,
        "r": r,
        "perm": perm,
        "inv_nv": (word >> INV_NV_OFFSET) & 0xFFFF,
        "beta": (word >> BETA_OFFSET) & 0xFFFFFF,
    }


# Rotation and real-value decomposition

def rotate(entry, y, nt, nr):
    z_real = [0] * 8
    qh = entry["qh"]
    y = [(int(re), int(im)) for re, im in y]
    for k in range(nt):
        re = 0
        im = 0
        for i in range(nr):
            qr, qi = qh[k][i]
            yr, yi = y[i]
            re += qr * yr - qi * yi
            im += qr * yi + qi * yr
        z_real[2 * k] = sat(rnd(re, 9), 17)
        z_real[2 * k + 1] = sat(rnd(im, 9), 17)
    return z_real


def real_r(entry, nt):
    complex_r = r_matrix(entry["r"])
    rr = [[0] * 8 for _ in range(8)]
    for k in range(nt):
        for j in range(k, nt):
            re, im = complex_r[k][j]
            rr[2 * k][2 * j] = re
            rr[2 * k][2 * j + 1] = sat(-im, 16)
            rr[2 * k + 1][2 * j] = im
            rr[2 * k + 1][2 * j + 1] = re
    return rr


# Tree search

def child_order(b, rho, m):
    if rho == 0:
        return list(range(m))
    i0 = sum(1 for j in range(m - 1) if b - rho * (2 * j + 2 - m) > 0)
    up = b - rho * symbol(i0, m) > 0
    order = [i0]
    above = i0 + 1
    below = i0 - 1
    take_above = up
    while len(order) < m:
        if above >= m:
            take_above = False
        elif below < 0:
            take_above = True
        if take_above:
            order.append(above)
            above += 1
        else:
            order.append(below)
            below -= 1
        take_above = not take_above
    return order


def label_shift(level):
    return 28 - 4 * (level - 1)


def label_index(label, level):
    return (label >> label_shift(level)) & 15


def list_sizes(nt, modulation, k):
    m = points(modulation)
    sizes = [min(k, m)]
    for level in range(2, 2 * nt + 1):
        sizes.append(min(k, sizes[-1] * child_count(modulation, level)))
    return sizes


def search(z_real, rr, nt, modulation, k, levels=False):
    m = points(modulation)
    depth = 2 * nt
    nodes = [(0, 0, z_real[depth - 1])]
    history = []
    for level, size in enumerate(list_sizes(nt, modulation, k), start=1):
        u = depth - level
        rho = rr[u][u]
        count = child_count(modulation, level)
        children = []
        for ped, label, b in nodes:
            for x in child_order(b, rho, m)[:count]:
                e = b - rho * symbol(x, m)
                child_ped = min(ped + e * e, PED_MAX)
                child_label = label | (x << label_shift(level))
                child_b = 0
                if level < depth:
                    acc = z_real[u - 1]
                    for v in range(u, depth):
                        acc -= rr[u - 1][v] * symbol(label_index(child_label, depth - v), m)
                    child_b = sat(acc, 17)
                children.append((child_ped, child_label, child_b))
        children.sort(key=lambda node: (node[0], node[1]))
        nodes = children[:size]
        history.append(nodes)
    return history if levels else nodes


# Candidates and LLRs

def candidate_points(label, nt):
    """PAM index of every real row, row 0 first."""
    depth = 2 * nt
    return [label_index(label, depth - u) for u in range(depth)]


def llrs(final_list, entry, nt, modulation, llr_shift, llr_clip):
    m = points(modulation)
    width = bits_per_dim(modulation)
    perm = entry["perm"]
    beta = entry["beta"]
    inv_nv = entry["inv_nv"]

    # corrected metric and lane bits per candidate
    candidates = []
    for ped, label, _ in final_list:
        index = candidate_points(label, nt)
        metric = ped - beta * sum(symbol(x, m) ** 2 for x in index)
        lane_bits = {}
        for u, x in enumerate(index):
            stream = perm[u // 2]
            gray = x ^ (x >> 1)
            for q in range(width):
                lane = 8 * stream + q + (width if u % 2 else 0)
                lane_bits[lane] = (gray >> (width - 1 - q)) & 1
        candidates.append((metric, lane_bits))

    # max-log per lane
    out = [0] * 32
    for stream in range(nt):
        for q in range(2 * width):
            lane = 8 * stream + q
            best = [None, None]
            for metric, lane_bits in candidates:
                bit = lane_bits[lane]
                if best[bit] is None or metric < best[bit]:
                    best[bit] = metric
            if best[1] is None:
                out[lane] = llr_clip
            elif best[0] is None:
                out[lane] = -llr_clip
            else:
                difference = best[1] - best[0]
                value = max(-127, min(127, rnd(difference * inv_nv, 24 + llr_shift)))

                # keep the sign of a difference that rounds to zero, for the hard decision
                if value == 0 and difference != 0:
                    value = 1 if difference > 0 else -1
                out[lane] = value
    return out


def detect_vector(entry, loaded, y, cfg):
    if not loaded:
        return [0] * 32, 1
    if isinstance(entry, int):
        entry = unpack_entry(entry)
    nt = cfg["nt"]
    z_real = rotate(entry, y, nt, cfg["nr"])
    rr = real_r(entry, nt)
    final = search(z_real, rr, nt, cfg["modulation"], cfg["k"])
    return llrs(final, entry, nt, cfg["modulation"], cfg["llr_shift"], cfg["llr_clip"]), 0


# Schedule figures

def early_issues(size, children):
    first = 1 if size >= 1 + 2 * children else 0
    second = 1 if size >= first + 1 + children else 0
    return first + second


def figures(nt, modulation, k, num_cores=NUM_CORES):
    sizes = list_sizes(nt, modulation, k)
    p = sizes[0]
    for level in range(2, 2 * nt):
        size = sizes[level - 1]
        p += 2 + size - early_issues(size, child_count(modulation, level))
    ii = max(-(-p // num_cores), nt, -(-(2 * p + 13) // (4 * num_cores)))
    latency = 2 * p + 2 * nt + 34
    return p, ii, latency, sizes[0]


# Reset release

# No input takes a stream beat or completes an APB access in cycle 0, the first cycle after the
# reset is released, because every ready comes from a register that the first clock edge sets.
# A beat offered earlier stays offered and is taken in this cycle at the earliest.
FIRST_ACCEPT_CYCLE = 1


# Acceptance

def _try_accept(vector, number, done, a, num_cores, parity):
    """Times of vector number if accepted in advance cycle a, and the conditions that fail."""
    cfg = vector["cfg"]
    nt = cfg["nt"]
    p, ii, latency, s1 = figures(nt, cfg["modulation"], cfg["k"], num_cores)
    slot = (number // num_cores) % 2
    previous = done[-1] if done else None
    same_slot = done[number - 2 * num_cores] if number >= 2 * num_cores else None
    before_slot = done[number - 4 * num_cores] if number >= 4 * num_cores else None
    same_core = done[number - num_cores] if number >= num_cores else None
    t = a + nt + 6
    s = t + 12 + ((t + 12 + parity + slot) & 1)
    failed = []
    if previous and a < previous["accept"] + previous["ii"]:
        failed.append(1)
    if same_slot and s < same_slot["end"]:
        failed.append(2)
    if before_slot and t < before_slot["end"]:
        failed.append(3)
    if same_core and t < same_core["t"] + (same_core["s1"] + 1) // 2:
        failed.append(4)
    if previous and a + latency < previous["due"] + nt:
        failed.append(5)
    times = {"accept": a, "due": a + latency, "t": t, "s": s, "end": s + 2 * p, "ii": ii,
             "s1": s1, "core": number % num_cores, "slot": slot, "p": p, "latency": latency}
    return failed, times


def schedule(vectors, num_cores=NUM_CORES, parity=0, first_cycle=0):
    """Acceptance and due cycles of vectors presented in order with advance always high.

    Every item has "cfg" (nt, modulation, k) and optionally "present", the cycle its beat is
    first presented (None: in the cycle after the previous acceptance, or cycle 0), and
    "bank_ready", the first cycle its bank is READY or ACTIVE for its job (default 0). Cycles are
    counted from the first vector's numbering, and parity is the advance cycle count of cycle 0
    modulo 2. No vector is accepted before first_cycle, which is FIRST_ACCEPT_CYCLE when cycle 0
    is the first cycle after reset. "held" lists the conditions that alone held the presented
    vector back in a cycle.
    """
    done = []
    for number, vector in enumerate(vectors):
        present = vector.get("present")
        if present is None:
            present = done[-1]["accept"] + 1 if done else 0
        a = max(present, vector.get("bank_ready", 0), first_cycle)
        held = set()
        while True:
            failed, times = _try_accept(vector, number, done, a, num_cores, parity)
            if not failed:
                break
            if len(failed) == 1:
                held.add(failed[0])
            a += 1
        done.append(dict(times, present=present, held=sorted(held)))
    return done


# Output buffer and advance

OUT_FIFO_DEPTH = 8
ADVANCE_LEAD = 2
ADVANCE_LIMIT = OUT_FIFO_DEPTH - ADVANCE_LEAD
FREE_AFTER_ADVANCE = 3
FREE_DELAY = 2


def schedule_with_sink(vectors, ready, num_cores=NUM_CORES, parity=0, start=0, stop=None,
                       after_reset=True):
    """Acceptance, LLR beat and bank FREE cycles with advance following the output buffer.

    vectors are as for schedule(), with "present" and "bank_ready" in clock cycles, and ready[c]
    is m_axis_llr_tready in clock cycle c. From cycle start, where the buffer is empty and the
    lead and the tree are high as after reset, the model runs the buffer cycle by cycle. The lead
    in cycle c is high while the buffer holds fewer than six beats, and advance is the lead of
    two cycles before. A vector accepted in advance cycle a writes its beat in advance cycle
    a + L - 1, and the head beat leaves in a cycle with tready high. Every time of the acceptance
    rule counts advance cycles, and parity is the advance count of cycle start modulo 2. When
    cycle start is the first cycle after reset (after_reset), no vector is accepted before
    start + FIRST_ACCEPT_CYCLE.

    The run ends at stop (a flush or reset), at the end of ready, or once nothing is left to
    predict. Each accepted vector gets "accept" (its clock cycle), "advance" (its advance cycle),
    "free" (the cycle from which its bank would be FREE were it the job's last vector, or None
    past the end) and "held". Also returned are the handshake cycles of the LLR beats and the
    largest fill.
    """
    end = len(ready) if stop is None else min(stop, len(ready))
    done = []
    clock_of = []
    writes = []
    pops = []
    fills = [0] * max(end - start, 0)
    fill = 0
    largest = 0
    held = set()
    earliest = start + FIRST_ACCEPT_CYCLE if after_reset else start
    for cycle in range(start, end):
        fills[cycle - start] = fill
        lead_behind = fills[cycle - start - ADVANCE_LEAD] if cycle - start >= ADVANCE_LEAD else 0
        advance = lead_behind < ADVANCE_LIMIT
        push = False
        if advance:
            a = len(clock_of)
            clock_of.append(cycle)
            if len(done) < len(vectors):
                number = len(done)
                vector = vectors[number]
                present = vector.get("present")
                if present is None:
                    present = done[-1]["accept"] + 1 if done else start
                if cycle >= max(present, vector.get("bank_ready", 0), earliest):
                    failed, times = _try_accept(vector, number, done, a, num_cores, parity)
                    if failed:
                        if len(failed) == 1:
                            held.add(failed[0])
                    else:
                        times["advance"] = a
                        times["present"] = present
                        times["held"] = sorted(held)
                        done.append(times)
                        writes.append(a + times["latency"] - 1)
                        held = set()
            if writes and writes[0] == a:
                push = True
                writes.pop(0)
        pop = fill > 0 and bool(ready[cycle])
        if pop:
            pops.append(cycle)
        fill += int(push) - int(pop)
        largest = max(largest, fill)
        finished = len(done) == len(vectors) and not writes and fill == 0
        if finished and (not done or len(clock_of) > done[-1]["advance"] + FREE_AFTER_ADVANCE):
            break
    for item in done:
        advance = item["advance"]
        item["accept"] = clock_of[advance]
        later = advance + FREE_AFTER_ADVANCE
        item["free"] = clock_of[later] + FREE_DELAY if later < len(clock_of) else None
    return done, pops, largest


# Channel timing

QR_SLOT = 16
TAKE_AFTER_BEAT = 2
READY_AFTER_MARKER = 90


def bank_ready_cycles(beats, cfgs):
    """First cycle in which each job's bank is READY, from the handshakes of its channel beats.

    beats are the channel beats since reset or flush in order, each with "cycle" (its handshake
    cycle, counted from reset), "subcarrier" and "last". cfgs gives each job's configuration.
    Complete matrices and end-of-job markers enter the QR unit in order, on slot cycles (a
    multiple of 16 from reset) and 16 cycles apart, from the second cycle after their last beat.
    A job whose tlast was not seen gets None.
    """
    ready = []
    taken = None
    rows = 0
    current = None
    job = 0
    for beat in beats:
        if job >= len(cfgs):
            raise ValueError("more channel jobs than configurations")
        nr = cfgs[job]["nr"]
        items = []
        if rows and beat["subcarrier"] != current:
            rows = 0
        if not rows:
            current = beat["subcarrier"]
        rows += 1
        if rows == nr:
            items.append("matrix")
            rows = 0
        if beat["last"]:
            items.append("marker")
            rows = 0
        for item in items:
            earliest = beat["cycle"] + TAKE_AFTER_BEAT
            slot = -(-earliest // QR_SLOT) * QR_SLOT
            taken = slot if taken is None else max(slot, taken + QR_SLOT)
            if item == "marker":
                ready.append(taken + READY_AFTER_MARKER)
                job += 1
    return ready + [None] * (len(cfgs) - len(ready))


def channel_handshakes(beats, cfgs, free_cycles, after_reset=True):
    """Handshake cycle of every channel beat since reset or flush.

    beats are the channel beats in order, each with "present" (the cycle it was first presented),
    "subcarrier" and "last". free_cycles gives for each job the cycle from which its bank is FREE
    again, or None where it is not known (schedule_with_sink() gives it with the job's last
    vector). tready is low in the cycle after every complete matrix and until the QR unit has
    taken the item before it, and after a job's last beat until the job's marker is taken and
    the next job's bank is FREE. After reset (after_reset, cycles counted from the release) no
    beat is taken before FIRST_ACCEPT_CYCLE, so a beat presented in reset or in cycle 0 waits for
    it. The list stops at the first beat that cannot be predicted.
    """
    cycles = []
    taken = None
    rows = 0
    current = None
    job = 0
    allowed = FIRST_ACCEPT_CYCLE if after_reset else 0
    first = True
    for beat in beats:
        if job >= len(cfgs):
            raise ValueError("more channel jobs than configurations")
        cycle = max(beat["present"], allowed)
        if first and job >= 2:
            if free_cycles[job - 2] is None:
                break
            cycle = max(cycle, free_cycles[job - 2])
        cycles.append(cycle)
        first = False
        allowed = cycle + 1

        if rows and beat["subcarrier"] != current:
            rows = 0
        if not rows:
            current = beat["subcarrier"]
        rows += 1
        items = []
        if rows == cfgs[job]["nr"]:
            items.append("matrix")
            rows = 0
        if beat["last"]:
            items.append("marker")
            rows = 0
        for item in items:
            before = taken
            earliest = cycle + TAKE_AFTER_BEAT
            slot = -(-earliest // QR_SLOT) * QR_SLOT
            taken = slot if before is None else max(slot, before + QR_SLOT)
            if item == "matrix":
                allowed = max(allowed, cycle + 2, before + 1 if before is not None else 0)
            if item == "marker":
                allowed = max(allowed, taken + 1)
                job += 1
                first = True
    return cycles

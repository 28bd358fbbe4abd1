"""Quick reference of the LDPC engine, written from doc/engine.rst."""

import functools
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))
import ldpc_schedule  # noqa: E402

APP_MAX = 511
MSG_MAX = 127

CRC_POLYS = {0: (24, [24, 23, 6, 5, 1, 0]),
             1: (24, [24, 23, 18, 17, 14, 11, 10, 7, 6, 5, 4, 3, 1, 0]),
             2: (16, [16, 12, 5, 0])}


def crc_ok(bits, sel):
    """Remainder of the message polynomial (CRC bits included) is zero."""
    degree, taps = CRC_POLYS[sel]
    poly = sum(1 << t for t in taps)
    reg = 0
    for b in bits:
        reg = (reg << 1) | int(b)
        if reg >> degree & 1:
            reg ^= poly
    return reg == 0


def crc_attach(bits, sel):
    degree, taps = CRC_POLYS[sel]
    poly = sum(1 << t for t in taps)
    reg = 0
    for b in list(bits) + [0] * degree:
        reg = (reg << 1) | int(b)
        if reg >> degree & 1:
            reg ^= poly
    return list(bits) + [(reg >> (degree - 1 - i)) & 1 for i in range(degree)]


def graph_dims(bg):
    rows, cols, kb = ldpc_schedule.GRAPH[bg]
    return rows, cols, kb


def load_app(bg, zc, kp, f, nf_len, values):
    _, ncol, kb = graph_dims(bg)
    k = kb * zc
    app = np.zeros((ncol, zc), dtype=np.int64)
    n = np.arange(ncol * zc)
    q = n - 2 * zc
    p = np.where(q < kp - 2 * zc, q, q - f)
    vals = np.zeros(ncol * zc, dtype=np.int64)
    ok = (n >= 2 * zc) & (p >= 0) & (p < nf_len) & ~((n >= kp) & (n < k))
    vals[ok] = np.asarray(values, dtype=np.int64)[p[ok]]
    vals[(n >= kp) & (n < k)] = APP_MAX
    return vals.reshape(ncol, zc)


def _message(row, k, signs):
    m1, m2, idx, sp = row
    mag = np.where(idx == k, m2, m1)
    neg = sp ^ signs
    return np.where(neg == 1, -mag, mag)


def decode(cmd, values, trace=None, variant=None, stats=None, per_iteration=None, soft=None):
    """Decode one block. cmd is a dict of the ECMD fields, values the NF_LEN channel values.

    Returns (bits, iterations, stop) with bits the K' decoded bits. A stats dict
    gets the read count and the stale reads (reads that miss the write of the
    layer before them on that column) over all iterations run. A per_iteration
    list gets (snapshot, syndrome clean, CRC passing) of every iteration up to
    the stop. A soft list gets the APP image (columns, Zc) that a stop at each
    iteration leaves, after every write up to two cycles before its decision.
    """
    bg, zc, kp, f = cmd["bg"], cmd["zc"], cmd["kp"], cmd["f"]
    ils = cmd["ils"]
    _, ncol, kb = graph_dims(bg)
    limit = cmd["iter_limit"]
    offset = cmd["offset"]
    rows = cmd["rows"]
    crc_sel = 0 if cmd["c"] > 1 else cmd["crc_sel"]
    app = load_app(bg, zc, kp, f, cmd["nf_len"], values)
    layers = ldpc_schedule.schedule(bg, variant)
    reads, writes, length = ldpc_schedule.timeline(layers, rows, limit)

    last_write = {}
    for w in writes:
        last_write[w[1]] = w[0]
    events = [(r[0], 0, r) for r in reads] + [(w[0], 1, w) for w in writes]
    events.sort(key=lambda e: (e[0], e[1]))

    stored = {}
    pending = {}
    syn_fail = [False] * limit
    flips = [False] * limit
    snapshots = [None] * limit
    zeros = np.zeros(zc, dtype=np.int64)
    last_reader = {}
    applied = set()
    stale = []
    cutoff = [last_write[i] + kb + 8 - 2 for i in range(limit)]
    for cycle, kind, ev in events:
        while soft is not None and len(soft) < limit and cutoff[len(soft)] < cycle:
            soft.append(app.copy())
        _, it, pos, k, col = ev
        layer = layers[pos]
        s = layer.shifts[col][ils] % zc
        if kind == 0:
            key = (it, pos)
            if k == 0:
                old = stored.get(pos)
                pending[key] = {"old": old, "t": [], "old_t": [], "min1": np.full(zc, MSG_MAX),
                                "min2": np.full(zc, MSG_MAX), "idx": np.zeros(zc, dtype=np.int64),
                                "parity": np.zeros(zc, dtype=np.int64)}
            rec = pending[key]
            writer = last_reader.get(col)
            stale.append((it, writer is not None and (writer, col) not in applied))
            last_reader[col] = key
            p = np.roll(app[col], -s)
            if rec["old"] is None:
                r_old = zeros
                old_t = zeros
            else:
                old_t = rec["old"][1][k]
                r_old = _message(rec["old"][0], k, old_t)
            q = p - r_old
            t = (q < 0).astype(np.int64)
            mag = np.minimum(np.abs(q), MSG_MAX)
            lower1 = mag < rec["min1"]
            lower2 = (~lower1) & (mag < rec["min2"])
            rec["min2"] = np.where(lower1, rec["min1"], np.where(lower2, mag, rec["min2"]))
            rec["min1"] = np.where(lower1, mag, rec["min1"])
            rec["idx"] = np.where(lower1, k, rec["idx"])
            rec["t"].append(t)
            rec["old_t"].append(old_t)
            rec["parity"] ^= (p < 0).astype(np.int64)
            if trace is not None:
                trace.append(("r", cycle, col))
            if k == layer.degree - 1:
                sp = np.bitwise_xor.reduce(np.array(rec["t"]), axis=0)
                m1 = np.maximum(rec["min1"] - offset, 0)
                m2 = np.maximum(rec["min2"] - offset, 0)
                rec["new"] = ((m1, m2, rec["idx"], sp), rec["t"])
                stored[pos] = rec["new"]
                if rec["parity"].any():
                    syn_fail[it] = True
        else:
            rec = pending[(it, pos)]
            new_row, new_t = rec["new"]
            r_new = _message(new_row, k, new_t[k])
            if rec["old"] is None:
                r_old = zeros
            else:
                r_old = _message(rec["old"][0], k, rec["old_t"][k])
            d = np.roll(r_new - r_old, s)
            before = app[col]
            after = np.clip(before + d, -APP_MAX, APP_MAX)
            flip = bool(((before < 0) != (after < 0)).any())
            app[col] = after
            applied.add(((it, pos), col))
            if trace is not None:
                trace.append(("w", cycle, col))
            for i in range(limit):
                if i * length <= cycle <= last_write[i]:
                    flips[i] |= flip
            if cycle == last_write[it]:
                snapshots[it] = (app[:kb].reshape(-1)[:kp] < 0).astype(np.int64)
    while soft is not None and len(soft) < limit:
        soft.append(app.copy())
    result = None
    for i in range(limit):
        syn = not syn_fail[i] and not flips[i]
        if per_iteration is not None:
            per_iteration.append((snapshots[i], syn, crc_ok(snapshots[i], crc_sel)))
        if cmd["es_syn"] and syn:
            result = (snapshots[i], i + 1, 1)
        elif cmd["es_crc"] and crc_ok(snapshots[i], crc_sel):
            result = (snapshots[i], i + 1, 2)
        elif i == limit - 1:
            result = (snapshots[i], limit, 0)
        if result is not None:
            break
    if stats is not None:
        run = [flag for it, flag in stale if it < result[1]]
        stats["reads"] = stats.get("reads", 0) + len(run)
        stats["stale"] = stats.get("stale", 0) + sum(run)
    return result


@functools.lru_cache(maxsize=None)
def _core_inverse(bg, zc, ils):
    """Inverse of the lifted core parity block over GF(2)."""
    graph = ldpc_schedule.base_graph(bg)
    _, _, kb = graph_dims(bg)
    n = 4 * zc
    a = np.zeros((n, n), dtype=np.uint8)
    for r in range(4):
        for cc in range(4):
            v = graph.get((r, kb + cc))
            if v is None:
                continue
            s = v[ils] % zc
            for j in range(zc):
                a[r * zc + j, cc * zc + (j + s) % zc] ^= 1
    aug = np.concatenate([a, np.eye(n, dtype=np.uint8)], axis=1)
    for col in range(n):
        pivot = col + int(np.argmax(aug[col:, col]))
        assert aug[pivot, col] == 1
        if pivot != col:
            aug[[col, pivot]] = aug[[pivot, col]]
        hit = aug[:, col].astype(bool)
        hit[col] = False
        aug[hit] ^= aug[col]
    return aug[:, n:]


def encode(bg, zc, ils, bits):
    """Systematic encoder of the lifted graph: K bits in, N_col Zc bits out."""
    graph = ldpc_schedule.base_graph(bg)
    nrows, ncol, kb = graph_dims(bg)
    x = np.zeros((ncol, zc), dtype=np.uint8)
    x[:kb] = np.asarray(bits, dtype=np.uint8).reshape(kb, zc)

    def term(r, c):
        return np.roll(x[c], -(graph[(r, c)][ils] % zc))

    rhs = np.zeros(4 * zc, dtype=np.uint8)
    for r in range(4):
        acc = np.zeros(zc, dtype=np.uint8)
        for c in range(kb):
            if (r, c) in graph:
                acc ^= term(r, c)
        rhs[r * zc:(r + 1) * zc] = acc
    core = (_core_inverse(bg, zc, ils).astype(np.int64) @ rhs.astype(np.int64)) % 2
    x[kb:kb + 4] = core.reshape(4, zc)
    for r in range(4, nrows):
        acc = np.zeros(zc, dtype=np.uint8)
        for c in range(kb + 4):
            if (r, c) in graph:
                acc ^= term(r, c)
        x[kb + 4 + r - 4] = acc
    return x.reshape(-1)


def soft_lines(cmd, app):
    """Soft packet lines of an APP image, by the interface chapter's layout."""
    zc, kp, f, nf_len = cmd["zc"], cmd["kp"], cmd["f"], cmd["nf_len"]
    p = np.arange(nf_len)
    q = np.where(p < kp - 2 * zc, p, p + f)
    n = q + 2 * zc
    values = np.clip(app.reshape(-1)[n], -127, 127)
    lines = []
    for line in range((nf_len + 31) // 32):
        word = 0
        for i, value in enumerate(values[32 * line:32 * line + 32]):
            word |= (int(value) & 0xFF) << (8 * i)
        lines.append(word)
    return lines


def check_codeword(bg, zc, ils, word, rows=None):
    graph = ldpc_schedule.base_graph(bg)
    nrows, ncol, _ = graph_dims(bg)
    x = np.asarray(word, dtype=np.uint8).reshape(ncol, zc)
    for r in range(nrows if rows is None else rows):
        acc = np.zeros(zc, dtype=np.uint8)
        for c in range(ncol):
            if (r, c) in graph:
                acc ^= np.roll(x[c], -(graph[(r, c)][ils] % zc))
        if acc.any():
            return False
    return True


# Slot-deadline governor, from the interface chapter's section of that name
T_LOAD = 160
T_TAIL = {1: 200, 2: 320}  # by the build's engine count


@functools.lru_cache(maxsize=None)
def iteration_timing():
    """T_ITER and T_DEC by (graph, rows), as the interface chapter's table gives them.

    The table is generated from the schedule by gen_iteration_timing.py, and
    test-engine_timing checks that the committed table equals a fresh run.
    """
    import gen_iteration_timing
    return {(bg, rows): gen_iteration_timing.iteration_timing(bg, rows)
            for bg, top in ((1, 46), (2, 42)) for rows in range(4, top + 1)}


def variant_timing(bg, rows, variant):
    """T_ITER and T_DEC of a test schedule, by the rules of the engine chapter's Timing section."""
    _, ncol, kb = graph_dims(bg)
    _, writes, length = ldpc_schedule.timeline(ldpc_schedule.schedule(bg, variant), rows, 2)
    last_write = max(w[0] for w in writes if w[1] == 0)
    return length, ncol + 7 + last_write + kb + 8


def signed32(x):
    x &= 0xFFFFFFFF
    return x - (1 << 32) if x & 0x80000000 else x


def governor_cap(t, deadline, c, r, engines, t_iter, min_iter, limit, gov):
    """Cap of block r of a job with c blocks, loaded at TIME t."""
    if not gov:
        return limit
    n = -(-(c - r) // engines)
    numerator = signed32(deadline - t - T_TAIL[engines] - n * T_LOAD)
    q = numerator // (n * t_iter) if numerator >= 0 else 0
    return min(max(q, min_iter), limit)


def backstop_time(deadline, c, r, engines, t_iter, min_iter):
    n = -(-(c - r) // engines)
    return (deadline - T_TAIL[engines] - (n - 1) * (T_LOAD + min_iter * t_iter)) & 0xFFFFFFFF


def governed_stop(iterations, es_syn, es_crc, cap, gov, min_iter, threshold, time_at_decision):
    """Iterations run and stop reason from the per-iteration outcomes.

    time_at_decision(i) gives TIME at the decision of iteration i.
    """
    for i, (_, syn, crc) in enumerate(iterations):
        if es_syn and syn:
            return i + 1, 1
        if es_crc and crc:
            return i + 1, 2
        if i + 1 == cap:
            return i + 1, 0
        if gov and i + 1 >= min_iter and signed32(time_at_decision(i) - threshold) >= 0:
            return i + 1, 3
    raise ValueError("no stop within the iterations given")

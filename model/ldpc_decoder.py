"""Layered LDPC decoder models: the bit-exact engine model and a float reference.

API
---

``decode_fixed(nf_values, bg, zc, kp, f, ncb, rows, iter_limit, offset,
es_syn, es_crc, crc_sel, stale=True, c=1)`` returns ``FixedResult(bits,
iterations, stop_reason, stale_reads)``.

``nf_values``
    int8 (or wider int) array of the ``NF_LEN = ncb - f`` non-filler
    circular-buffer values in circular-buffer order, as the engine receives
    them on ``ld``. Shape ``(NF_LEN,)`` for one block or ``(B, NF_LEN)`` for
    a batch of blocks that share every other argument.
``bg``
    base graph, 1 or 2.
``zc``, ``kp``, ``f``, ``ncb``
    lifting size, K' (bits with CRC, fillers excluded), filler count F and
    Ncb (38.212, 5.2.2, 5.3.2 and 5.4.2.1).
``rows``
    ROWS of the engine command, 4 to 46 for BG1 and 4 to 42 for BG2.
``iter_limit``
    ITER_LIMIT, 1 to 63.
``offset``
    OFFSET, the min-sum offset in message LSBs (0 to 15).
``es_syn``, ``es_crc``
    early-stop enables.
``crc_sel``
    ``CRC_24B`` (0), ``CRC_24A`` (1) or ``CRC_16`` (2), the ``PUD_CRC_*``
    codes. The engine checks CRC24B whenever ``c`` is above 1.
``stale``
    True runs the engine's cycle schedule with its stale reads. False keeps
    the layer and column orders but lets every read see every earlier write,
    which is a plain fixed-point layered decoder.
``c``
    code blocks in the transport block.

``bits`` is a uint8 array of the K' decoded bits (``(B, K')`` for a batch).
``iterations`` is the ITERS of the decoded block header, 1 to
``iter_limit``. ``stop_reason`` is ``STOP_LIMIT`` (0), ``STOP_SYNDROME`` (1)
or ``STOP_CRC`` (2), the ``PUD_STOP_*`` codes. For a batch both are int
arrays of length B, otherwise Python ints. ``stale_reads`` counts the reads
of one iteration (the second) that miss the write of an earlier layer on the
same column. It depends only on ``bg`` and ``rows``.

``decode_float(llr, bg, zc, kp, f, ncb, rows, iter_limit, offset,
es_syn=False, natural=False)`` returns ``FloatResult(bits, iterations,
stop_reason)``. ``llr`` is a float array laid out like ``nf_values``
(positive for bit 0) and ``offset`` is in the units of ``llr``. It runs the
engine's layer and column order with fresh reads, no quantization and no
saturation, and with ``es_syn`` stops once the hard decisions satisfy every
active row. ``natural`` runs rows 0 up and columns in ascending order.

With a list as ``trace`` every decision appends an
``IterationDecision(bits, clean, crc_ok)``, one array per block, whatever
the early-stop enables say, so a block can be replayed at any cap or stop
iteration. Iterations past the last block's stop are not decided.

``soft_output(nf_values, bg, zc, kp, f, ncb, rows, iterations, iter_limit,
offset)`` returns ``SoftResult(values, changed)`` for one block that stopped
after ``iterations`` iterations. ``values`` is an int8 array of the
``NF_LEN`` soft values in non-filler order, each the APP value at the stop
saturated to [-127, 127]. ``changed`` lists the non-filler indices whose sign
changed between the close of the last syndrome window and the stop.

``channel_columns(nf_values, bg, zc, kp, f, ncb)`` gives the APP memory
image after the load, shape ``(B, columns, zc)``, and ``engine_timeline(bg,
zc, rows, iter_limit)`` the cycle of every read and write.
"""

from collections import namedtuple
from functools import lru_cache

import numpy as np

try:
    from model import ldpc_schedule as _schedule
except ImportError:
    try:
        import ldpc_schedule as _schedule
    except ImportError:
        _schedule = None

CRC_24B = 0
CRC_24A = 1
CRC_16 = 2

STOP_LIMIT = 0
STOP_SYNDROME = 1
STOP_CRC = 2

APP_MAX = 511
MSG_MAX = 127
FILLER_VALUE = APP_MAX
WRITE_DELAY = 11
FLOAT_FILLER = 1.0e4

SYSTEMATIC_COLUMNS = {1: 22, 2: 10}
GRAPH_ROWS = {1: 46, 2: 42}

LIFTING_SETS = (
    (2, 4, 8, 16, 32, 64, 128, 256),
    (3, 6, 12, 24, 48, 96, 192, 384),
    (5, 10, 20, 40, 80, 160, 320),
    (7, 14, 28, 56, 112, 224),
    (9, 18, 36, 72, 144, 288),
    (11, 22, 44, 88, 176, 352),
    (13, 26, 52, 104, 208),
    (15, 30, 60, 120, 240),
)

CRC_POLYS = {
    CRC_24A: (24, 0x864CFB),
    CRC_24B: (24, 0x800063),
    CRC_16: (16, 0x1021),
}

FixedResult = namedtuple("FixedResult", "bits iterations stop_reason stale_reads")
FloatResult = namedtuple("FloatResult", "bits iterations stop_reason")
IterationDecision = namedtuple("IterationDecision", "bits clean crc_ok")
SoftResult = namedtuple("SoftResult", "values changed")


def lifting_set(zc):
    for index, sizes in enumerate(LIFTING_SETS):
        if zc in sizes:
            return index
    raise ValueError(f"{zc} is not a lifting size")


@lru_cache(maxsize=None)
def _engine_layers(bg):
    if _schedule is None:
        raise ImportError("model/ldpc_schedule.py is needed for the layer schedule")
    return tuple(_schedule.schedule(bg))


@lru_cache(maxsize=None)
def layer_plan(bg, zc, rows):
    """Active layers in engine order.

    Each entry is (row, reads, writes, idle_before) where reads lists the
    (column, shift) of every edge in read order, writes the edge numbers (read
    positions) in write order, and idle_before the idle slots ahead of each read.
    """
    ils = lifting_set(zc)
    plan = []
    for layer in _engine_layers(bg):
        if layer.row >= rows:
            continue
        reads = tuple((c, layer.shifts[c][ils] % zc) for c in layer.reads)
        writes = tuple(layer.reads.index(c) for c in layer.writes)
        plan.append((layer.row, reads, writes, tuple(layer.idle_before)))
    return tuple(plan)


@lru_cache(maxsize=None)
def natural_plan(bg, zc, rows):
    """Rows in order 0 to rows - 1, columns in ascending order, like layer_plan."""
    plan = sorted(layer_plan(bg, zc, rows))
    result = []
    for row, reads, _, _ in plan:
        ordered = tuple(sorted(reads))
        result.append((row, ordered, tuple(range(len(ordered))), (0,) * len(ordered)))
    return tuple(result)


def active_columns(bg, rows):
    return SYSTEMATIC_COLUMNS[bg] + rows


# Engine timing


@lru_cache(maxsize=None)
def engine_timeline(bg, zc, rows, iter_limit, stale=True):
    """Reads and writes of a decode in the order the APP memory sees them.

    Returns (events, length, window_start, last_write, stale_reads). An event
    is (cycle, kind, iteration, layer slot, edge) with kind 0 for a read and 1
    for a write, ordered by cycle with the read first in a shared cycle. With
    stale False every layer reads after the previous layer has written.
    """
    plan = layer_plan(bg, zc, rows)
    length = sum(len(reads) + sum(idle) for _, reads, _, idle in plan)
    events = []
    slot = 0
    write_free = None
    for iteration in range(iter_limit):
        for position, (_, reads, writes, idle) in enumerate(plan):
            for edge in range(len(reads)):
                slot += idle[edge]
                events.append((slot, 0, iteration, position, edge))
                slot += 1
            if stale:
                first = slot - 1 + WRITE_DELAY
                if write_free is not None:
                    first = max(first, write_free)
            else:
                first = slot
            for j, edge in enumerate(writes):
                events.append((first + j, 1, iteration, position, edge))
            write_free = first + len(writes)
            if not stale:
                slot = write_free
    events.sort()

    window_start = [iteration * length for iteration in range(iter_limit)]
    if not stale:
        window_start = [None] * iter_limit
        for cycle, kind, iteration, _, _ in events:
            if window_start[iteration] is None:
                window_start[iteration] = cycle
    last_write = [0] * iter_limit
    for cycle, kind, iteration, _, _ in events:
        if kind == 1:
            last_write[iteration] = cycle

    # Stale reads of the second iteration
    probe = min(1, iter_limit - 1)
    pending = {}
    stale_reads = 0
    for cycle, kind, iteration, position, edge in events:
        column = plan[position][1][edge][0]
        key = (iteration, position)
        if kind == 0:
            if iteration == probe and any(k < key for k in pending.get(column, ())):
                stale_reads += 1
            pending.setdefault(column, set()).add(key)
        else:
            pending[column].discard(key)

    return tuple(events), length, tuple(window_start), tuple(last_write), stale_reads


# Channel load


@lru_cache(maxsize=None)
def _load_map(bg, zc, kp, f, ncb):
    """Source index into the non-filler buffer for every APP position.

    -1 marks a zero (punctured or beyond Ncb), -2 a filler.
    """
    columns = SYSTEMATIC_COLUMNS[bg] + GRAPH_ROWS[bg]
    k = SYSTEMATIC_COLUMNS[bg] * zc
    n = np.arange(columns * zc)
    position = n - 2 * zc
    source = np.full(n.shape, -1, dtype=np.int64)
    inside = (position >= 0) & (position < ncb)
    filler = (n >= kp) & (n < k)
    before = inside & (n < kp)
    after = inside & (n >= k)
    source[before] = position[before]
    source[after] = position[after] - f
    source[inside & filler] = -2
    return source.reshape(columns, zc)


def channel_columns(nf_values, bg, zc, kp, f, ncb, filler=FILLER_VALUE):
    values = np.atleast_2d(np.asarray(nf_values))
    if values.dtype.kind in "iu":
        values = values.astype(np.int16)
    if values.shape[1] != ncb - f:
        raise ValueError(f"expected {ncb - f} values, got {values.shape[1]}")
    source = _load_map(bg, zc, kp, f, ncb)
    padded = np.concatenate(
        [values, np.zeros((values.shape[0], 1), values.dtype)], axis=1
    )
    index = np.where(source >= 0, source, values.shape[1])
    image = padded[:, index]
    image[:, source == -2] = filler
    return image


# CRC


@lru_cache(maxsize=None)
def _crc_matrix(length, crc_sel):
    width, poly = CRC_POLYS[crc_sel]
    mask = (1 << width) - 1
    remainders = np.zeros((length, width), dtype=np.int64)
    state = 1
    for i in range(length - 1, -1, -1):
        remainders[i] = [(state >> (width - 1 - b)) & 1 for b in range(width)]
        state <<= 1
        if state >> width:
            state = (state ^ poly) & mask
    return remainders


def crc_remainder(bits, crc_sel):
    """CRC remainder of each row of bits (MSB first), zero when the CRC passes."""
    bits = np.atleast_2d(bits)
    matrix = _crc_matrix(bits.shape[1], crc_sel)
    return (bits.astype(np.int64) @ matrix) & 1


def crc_passes(bits, crc_sel):
    return ~np.any(crc_remainder(bits, crc_sel), axis=1)


# Fixed-point engine


def _rotation_indices(zc, shift):
    lanes = np.arange(zc)
    return (lanes + shift) % zc, (lanes - shift) % zc


def decode_fixed(
    nf_values,
    bg,
    zc,
    kp,
    f,
    ncb,
    rows,
    iter_limit,
    offset,
    es_syn,
    es_crc,
    crc_sel,
    stale=True,
    c=1,
    trace=None,
):
    single = np.asarray(nf_values).ndim == 1
    channel = channel_columns(nf_values, bg, zc, kp, f, ncb).astype(np.int16)
    blocks = channel.shape[0]
    app = channel[:, : active_columns(bg, rows), :].copy()
    crc_kind = CRC_24B if c > 1 else crc_sel

    plan = layer_plan(bg, zc, rows)
    events, _, window_start, last_write, stale_reads = engine_timeline(
        bg, zc, rows, iter_limit, bool(stale)
    )
    rotations = {}
    for _, reads, _, _ in plan:
        for _, shift in reads:
            rotations.setdefault(shift, _rotation_indices(zc, shift))

    # Compressed rows per layer slot
    stored = [None] * len(plan)
    gathered = {}
    differences = {}
    failed = {}
    flipped = np.zeros((iter_limit, blocks), bool)

    systematic = SYSTEMATIC_COLUMNS[bg]
    done = np.zeros(blocks, bool)
    out_bits = np.zeros((blocks, kp), np.uint8)
    out_iters = np.zeros(blocks, np.int64)
    out_reason = np.zeros(blocks, np.int64)

    for cycle, kind, iteration, position, edge in events:
        _, reads, _, _ = plan[position]
        column, shift = reads[edge]
        forward, inverse = rotations[shift]
        key = (iteration, position)

        if kind == 0:
            value = app[:, column, :][:, forward]
            old = _message(stored[position], edge)
            if key not in gathered:
                gathered[key] = ([], np.zeros((blocks, zc), bool))
            gathered[key][0].append((value - old, old))
            gathered[key][1][:] ^= value < 0

            if len(gathered[key][0]) == len(reads):
                collected, parity = gathered.pop(key)
                stored[position], differences[key] = _check_update(collected, offset)
                failed[iteration] = failed.get(iteration, np.zeros(blocks, bool))
                failed[iteration] |= np.any(parity, axis=1)
            continue

        # Write of one edge
        before = app[:, column, :]
        after = np.clip(before + differences[key][edge][:, inverse], -APP_MAX, APP_MAX)
        flip = np.any((before < 0) != (after < 0), axis=1)
        app[:, column, :] = after
        for window in (iteration, iteration + 1):
            if window < iter_limit and window_start[window] <= cycle <= last_write[window]:
                flipped[window] |= flip

        if cycle == last_write[iteration]:
            differences = {k: v for k, v in differences.items() if k[0] > iteration}
            snapshot = app[:, :systematic, :].reshape(blocks, -1)[:, :kp] < 0
            snapshot = snapshot.astype(np.uint8)
            count = iteration + 1
            clean = ~failed.pop(iteration) & ~flipped[iteration]
            if trace is not None:
                trace.append(IterationDecision(snapshot.copy(), clean.copy(),
                                               crc_passes(snapshot, crc_kind)))
            stop_syn = ~done & bool(es_syn) & clean
            stop_crc = ~done & ~stop_syn
            if es_crc:
                stop_crc &= crc_passes(snapshot, crc_kind)
            else:
                stop_crc[:] = False
            stop_limit = ~done & ~stop_syn & ~stop_crc & (count == iter_limit)
            for mask, reason in (
                (stop_syn, STOP_SYNDROME),
                (stop_crc, STOP_CRC),
                (stop_limit, STOP_LIMIT),
            ):
                out_bits[mask] = snapshot[mask]
                out_iters[mask] = count
                out_reason[mask] = reason
                done |= mask
            if done.all():
                break

    if single:
        return FixedResult(out_bits[0], int(out_iters[0]), int(out_reason[0]), stale_reads)
    return FixedResult(out_bits, out_iters, out_reason, stale_reads)


# Soft output

SOFT_MAX = 127

# The stop is decided Kb + 8 cycles after the stopping iteration's last
# write, and a write lands two cycles after its own cycle, so the soft values
# hold every write up to Kb + 6 cycles after that last write
SOFT_LAG = {bg: kb + 6 for bg, kb in SYSTEMATIC_COLUMNS.items()}


def soft_output(nf_values, bg, zc, kp, f, ncb, rows, iterations, iter_limit, offset):
    """APP values of a block at its stop, in non-filler order, and the
    non-filler indices whose sign changed after the syndrome window closed.

    The stop comes after ``iterations`` iterations, whatever its reason. The
    reads of the next iteration run up to the stop unless the block reached
    ITER_LIMIT, so its early writes are included.
    """
    values = np.asarray(nf_values)
    if values.ndim != 1:
        raise ValueError("soft_output takes one block")
    if not 1 <= iterations <= iter_limit:
        raise ValueError(f"{iterations} iterations with ITER_LIMIT {iter_limit}")
    image = channel_columns(values, bg, zc, kp, f, ncb).astype(np.int16)[0]
    active = active_columns(bg, rows)
    app = image[:active, :].copy()

    plan = layer_plan(bg, zc, rows)
    runs = min(iterations + 1, iter_limit)
    events, _, _, last_write, _ = engine_timeline(bg, zc, rows, runs)
    close = last_write[iterations - 1]
    cut = close + SOFT_LAG[bg]
    rotations = {}
    for _, reads, _, _ in plan:
        for _, shift in reads:
            rotations.setdefault(shift, _rotation_indices(zc, shift))

    stored = [None] * len(plan)
    gathered = {}
    differences = {}
    at_close = None
    for cycle, kind, iteration, position, edge in events:
        if cycle > cut:
            break
        if cycle > close and at_close is None:
            at_close = app.copy()
        _, reads, _, _ = plan[position]
        column, shift = reads[edge]
        forward, inverse = rotations[shift]
        key = (iteration, position)
        if kind == 0:
            value = app[column][forward][None, :]
            old = _message(stored[position], edge)
            gathered.setdefault(key, []).append((value - old, old))
            if len(gathered[key]) == len(reads):
                stored[position], differences[key] = _check_update(gathered.pop(key), offset)
            continue
        app[column] = np.clip(app[column] + differences[key][edge][0][inverse], -APP_MAX, APP_MAX)
    if at_close is None:
        at_close = app.copy()

    image[:active, :] = app
    before = image.copy()
    before[:active, :] = at_close
    source = _load_map(bg, zc, kp, f, ncb)
    kept = source >= 0
    order = np.argsort(source[kept])
    soft = np.clip(image[kept][order], -SOFT_MAX, SOFT_MAX).astype(np.int8)
    flipped = ((before[kept] < 0) != (image[kept] < 0))[order]
    return SoftResult(soft, np.nonzero(flipped)[0])


def _message(row, edge):
    if row is None:
        return 0
    low1, low2, where, signs = row
    magnitude = np.where(where == edge, low2, low1)
    return np.where(signs[:, edge, :], -magnitude, magnitude)


def _check_update(collected, offset):
    """Offset min-sum of one layer: the new compressed row and new minus old per edge."""
    values = np.stack([q for q, _ in collected], axis=1)
    old = np.stack([np.broadcast_to(r, q.shape) for q, r in collected], axis=1)
    magnitude = np.minimum(np.abs(values), MSG_MAX)
    negative = values < 0

    # Ties keep the older edge, as argmin does
    where = np.argmin(magnitude, axis=1)
    low1 = np.take_along_axis(magnitude, where[:, None, :], axis=1)[:, 0, :]
    masked = magnitude.copy()
    np.put_along_axis(masked, where[:, None, :], MSG_MAX, axis=1)
    low2 = np.min(masked, axis=1)

    product = np.logical_xor.reduce(negative, axis=1)
    low1 = np.maximum(low1 - offset, 0).astype(np.int16)
    low2 = np.maximum(low2 - offset, 0).astype(np.int16)
    signs = negative ^ product[:, None, :]

    edges = np.arange(values.shape[1])[None, :, None]
    new = np.where(edges == where[:, None, :], low2[:, None, :], low1[:, None, :])
    new = np.where(signs, -new, new)
    return (low1, low2, where, signs), (new - old).astype(np.int16).transpose(1, 0, 2)


# Floating-point reference


def decode_float(
    llr, bg, zc, kp, f, ncb, rows, iter_limit, offset, es_syn=False, natural=False
):
    single = np.asarray(llr).ndim == 1
    channel = channel_columns(
        np.asarray(llr, dtype=np.float64), bg, zc, kp, f, ncb, filler=FLOAT_FILLER
    )
    blocks = channel.shape[0]
    app = channel[:, : active_columns(bg, rows), :].copy()
    plan = natural_plan(bg, zc, rows) if natural else layer_plan(bg, zc, rows)
    messages = [np.zeros((blocks, len(reads), zc)) for _, reads, _, _ in plan]
    systematic = SYSTEMATIC_COLUMNS[bg]

    done = np.zeros(blocks, bool)
    out_bits = np.zeros((blocks, kp), np.uint8)
    out_iters = np.zeros(blocks, np.int64)
    out_reason = np.zeros(blocks, np.int64)

    for iteration in range(iter_limit):
        for position, (_, reads, _, _) in enumerate(plan):
            degree = len(reads)
            values = np.empty((blocks, degree, zc))
            for edge, (column, shift) in enumerate(reads):
                forward, _ = _rotation_indices(zc, shift)
                values[:, edge, :] = app[:, column, :][:, forward]
            values -= messages[position]

            magnitude = np.abs(values)
            where = np.argmin(magnitude, axis=1)
            low1 = np.take_along_axis(magnitude, where[:, None, :], axis=1)[:, 0, :]
            masked = magnitude.copy()
            np.put_along_axis(masked, where[:, None, :], np.inf, axis=1)
            low2 = np.min(masked, axis=1)
            low1 = np.maximum(low1 - offset, 0.0)
            low2 = np.maximum(low2 - offset, 0.0)
            negative = values < 0
            product = np.logical_xor.reduce(negative, axis=1)
            edges = np.arange(degree)[None, :, None]
            new = np.where(edges == where[:, None, :], low2[:, None, :], low1[:, None, :])
            new = np.where(negative ^ product[:, None, :], -new, new)
            messages[position] = new

            for edge, (column, shift) in enumerate(reads):
                _, inverse = _rotation_indices(zc, shift)
                app[:, column, :] = (values[:, edge, :] + new[:, edge, :])[:, inverse]

        count = iteration + 1
        decisions = app < 0
        stop_syn = np.zeros(blocks, bool)
        if es_syn:
            stop_syn = ~done & _syndrome_clean(decisions, plan, zc)
        stop_limit = ~done & ~stop_syn & (count == iter_limit)
        bits = decisions[:, :systematic, :].reshape(blocks, -1)[:, :kp]
        for mask, reason in ((stop_syn, STOP_SYNDROME), (stop_limit, STOP_LIMIT)):
            out_bits[mask] = bits[mask]
            out_iters[mask] = count
            out_reason[mask] = reason
        done |= stop_syn | stop_limit
        if done.all():
            break

    if single:
        return FloatResult(out_bits[0], int(out_iters[0]), int(out_reason[0]))
    return FloatResult(out_bits, out_iters, out_reason)


def syndrome_clean(decisions, bg, zc, rows):
    """True per block when hard decisions (B, columns, zc) satisfy every active row."""
    return _syndrome_clean(decisions, layer_plan(bg, zc, rows), zc)


def _syndrome_clean(decisions, plan, zc):
    dirty = np.zeros(decisions.shape[0], bool)
    for _, reads, _, _ in plan:
        parity = np.zeros((decisions.shape[0], zc), bool)
        for column, shift in reads:
            forward, _ = _rotation_indices(zc, shift)
            parity ^= decisions[:, column, :][:, forward]
        dirty |= np.any(parity, axis=1)
    return ~dirty

#!/usr/bin/env python3
"""Base graphs of 38.212 and the layer schedule of the LDPC engine.

The base graphs (Tables 5.3.2-2 and 5.3.2-3) are read from the data files
that ship with the py3gpp package.  ``schedule(bg)`` returns the layer order,
the read and write order of each layer's columns, the idle read slots and the
shift values of every set index.  ``timeline()`` gives the cycle of every read
and write of a decode, which is all that the engine's stale reads depend on.

Run as a script to write the engine's ROM modules into ``rtl/engine/``.
"""

import csv
import functools
import io
import math
import os
import random
import sys
from dataclasses import dataclass, field

# Graph shapes: rows, columns, systematic columns
GRAPH = {1: (46, 68, 22), 2: (42, 52, 10)}

# Lifting sizes of Table 5.3.2-1, by set index
LIFTING_SETS = [
    [2, 4, 8, 16, 32, 64, 128, 256],
    [3, 6, 12, 24, 48, 96, 192, 384],
    [5, 10, 20, 40, 80, 160, 320],
    [7, 14, 28, 56, 112, 224],
    [9, 18, 36, 72, 144, 288],
    [11, 22, 44, 88, 176, 352],
    [13, 26, 52, 104, 208],
    [15, 30, 60, 120, 240],
]

# Engine timing that the schedule depends on (see doc/engine.rst)
WRITE_DELAY = 11
IDLE_LIMIT = 12
QUEUE_DEPTH = 64
ROW_QUEUE_DEPTH = 8
MIN_ROWS = 4

ROM_DIR = os.path.join("rtl", "engine")
ROM_FILES = ("pud_bg_entry_rom.v", "pud_bg_layer_rom.v", "pud_crc_rom.v")

# Row counts whose stale fractions the idle slots are placed against
IDLE_ROWS = {1: (46, 30, 20, 10), 2: (42, 30, 18, 18, 18, 10)}

# Idle slots found by search_idles() (--idles BG), as (row, read position)
IDLE_SLOTS = {
    1: [(25, 0), (6, 0), (6, 0), (6, 0), (6, 0), (6, 0), (28, 0), (28, 0)],
    2: [(7, 0), (7, 0), (8, 0), (7, 0), (7, 0), (24, 0), (8, 0), (8, 0), (8, 0)],
}

# Read and write orders per row, where search_schedule() placed them; other
# graphs take them from _refine_columns()
COLUMN_ORDERS = {}

# Layer orders found by search_order() (run this file with --search BG STEPS [ROWS,.. [SEED]])
LAYER_ORDER = {
    1: [
        18, 19, 24, 22, 45, 30, 36, 33, 39, 11, 2, 12, 5, 34, 44, 26, 3, 32, 38, 0, 31, 42, 40,
        28, 6, 13, 16, 41, 10, 35, 15, 4, 1, 25, 29, 9, 8, 37, 7, 27, 23, 43, 21, 20, 17, 14,
    ],
    2: [
        8, 4, 15, 1, 40, 22, 31, 18, 19, 7, 37, 28, 30, 32, 23, 29, 9, 14, 16, 26, 39, 25, 6, 10,
        2, 33, 24, 35, 11, 34, 27, 21, 0, 5, 17, 13, 36, 20, 12, 38, 41, 3,
    ],
}


def set_index(zc):
    for ils, sizes in enumerate(LIFTING_SETS):
        if zc in sizes:
            return ils
    raise ValueError(f"{zc} is not a lifting size")


def lifting_sizes():
    return sorted(z for sizes in LIFTING_SETS for z in sizes)


@functools.lru_cache(maxsize=None)
def base_graph(bg):
    """Return {(row, col): [V for set 0..7]} of base graph 1 or 2."""
    from importlib.resources import files

    text = files("py3gpp.codes").joinpath(f"bg{bg}.csv").read_text()
    rows = list(csv.reader(io.StringIO(text), delimiter=";"))
    graph = {}
    row = None
    for line in rows[2:]:
        if not line or not line[1].strip():
            continue
        if line[0].strip():
            row = int(line[0])
        col = int(line[1])
        graph[(row, col)] = [int(v) for v in line[2:10]]
    nrows, ncols, _ = GRAPH[bg]
    assert len(graph) == {1: 316, 2: 197}[bg]
    assert max(r for r, _ in graph) == nrows - 1
    assert max(c for _, c in graph) == ncols - 1
    return graph


@dataclass
class Layer:
    row: int
    reads: list  # columns in read order
    writes: list  # columns in write order
    idle_before: list  # idle read slots ahead of each read
    shifts: dict = field(default_factory=dict)  # column -> V per set index

    @property
    def degree(self):
        return len(self.reads)


def row_columns(bg):
    graph = base_graph(bg)
    nrows = GRAPH[bg][0]
    cols = [[] for _ in range(nrows)]
    for (r, c) in sorted(graph):
        cols[r].append(c)
    return cols


def timeline(layers, rows=None, iterations=2):
    """Cycle of every read and write of a decode.

    Returns (reads, writes, length): reads as (cycle, iteration, layer
    position, read position, column), writes as (cycle, iteration, layer
    position, read position, column), and the read slots per iteration.
    Cycles count from the first read slot of the decode.
    """
    active = [(i, l) for i, l in enumerate(layers) if rows is None or l.row < rows]
    length = sum(l.degree + sum(l.idle_before) for _, l in active)
    reads = []
    writes = []
    slot = 0
    write_free = None
    for it in range(iterations):
        for pos, layer in active:
            for k, col in enumerate(layer.reads):
                slot += layer.idle_before[k]
                reads.append((slot, it, pos, k, col))
                slot += 1
            start = slot - 1 + WRITE_DELAY
            if write_free is not None:
                start = max(start, write_free)
            for j, col in enumerate(layer.writes):
                writes.append((start + j, it, pos, layer.reads.index(col), col))
            write_free = start + layer.degree
    return reads, writes, length


def stale_reads(layers, rows=None, iterations=2, count_from=1):
    """Count reads that miss the write of the layer before them on that column."""
    reads, writes, _ = timeline(layers, rows, iterations)
    write_at = {}
    for cycle, it, pos, _, col in writes:
        write_at[(it, pos, col)] = cycle
    order = [(it, pos) for it in range(iterations) for pos, l in enumerate(layers)
             if rows is None or l.row < rows]
    index = {key: n for n, key in enumerate(order)}
    last_writer = {}
    layer_cols = {pos: set(l.reads) for pos, l in enumerate(layers)}
    stale = 0
    seq = []
    for cycle, it, pos, _, col in reads:
        seq.append((cycle, it, pos, col))
    # walk layers in order and remember the latest writer of every column
    by_layer = {}
    for cycle, it, pos, col in seq:
        by_layer.setdefault((it, pos), []).append((cycle, col))
    for key in order:
        it, pos = key
        for cycle, col in by_layer[key]:
            writer = last_writer.get(col)
            if writer is not None and it >= count_from:
                if write_at[writer + (col,)] >= cycle:
                    stale += 1
        for col in layer_cols[pos]:
            last_writer[col] = key
    return stale


def _queue_bounds(layers, rows):
    """Edges between a read and its write, layers waiting for writes, and the write tail."""
    reads, writes, length = timeline(layers, rows, 3)
    events = [(c, 1) for c, *_ in reads] + [(c, -1) for c, *_ in writes]
    events.sort()
    level = 0
    peak = 0
    for _, delta in events:
        level += delta
        peak = max(peak, level)
    # a layer holds a row entry from its last read + 3 to its first write - 3
    held = {}
    for c, it, pos, _, _ in reads:
        held.setdefault((it, pos), [c, None])[0] = c + 3
    for c, it, pos, _, _ in writes:
        if held[(it, pos)][1] is None:
            held[(it, pos)][1] = c - 3
    rows_peak = max(sum(1 for a, b in held.values() if a <= t <= b) for t, _ in events)
    lag = max(w[0] for w in writes if w[1] == 0) - length
    return peak, rows_peak, lag, length


def _order_layers(bg, rng):
    cols = row_columns(bg)
    nrows = len(cols)
    sets = [set(c) for c in cols]
    order = [rng.randrange(MIN_ROWS)]
    left = set(range(nrows)) - set(order)
    while left:
        def cost(r):
            c = 3 * len(sets[r] & sets[order[-1]])
            if len(order) > 1:
                c += len(sets[r] & sets[order[-2]])
            return (c, rng.random())
        nxt = min(sorted(left), key=cost)
        order.append(nxt)
        left.remove(nxt)
    return order, cols


def _build(bg, order, cols):
    graph = base_graph(bg)
    layers = []
    for r in order:
        reads = list(cols[r])
        layers.append(Layer(r, reads, list(reads), [0] * len(reads),
                            {c: graph[(r, c)] for c in reads}))
    return layers


def _refine_columns(layers, rows=None):
    """Reorder reads by when their columns become fresh and writes by when they are needed."""
    reads, writes, _ = timeline(layers, rows, 3)
    write_at = {}
    for cycle, it, pos, _, col in writes:
        if it == 1:
            write_at[(pos, col)] = cycle
    read_at = {}
    for cycle, it, pos, _, col in reads:
        if it == 1:
            read_at[(pos, col)] = cycle
    n = len(layers)
    for pos, layer in enumerate(layers):
        # fresh time of each read: the write of the previous layer holding the column
        ready = {}
        for col in layer.reads:
            t = -1
            for back in range(1, n):
                prev = (pos - back) % n
                if col in layers[prev].reads:
                    t = write_at.get((prev, col), -1)
                    if prev > pos:
                        t -= len(reads) // 3
                    break
            ready[col] = t
        layer.reads.sort(key=lambda c: (ready[c], c))
        need = {}
        for col in layer.writes:
            t = 1 << 30
            for ahead in range(1, n):
                nxt = (pos + ahead) % n
                if col in layers[nxt].reads:
                    t = read_at.get((nxt, col), 1 << 30)
                    if nxt < pos:
                        t += len(reads) // 3
                    break
            need[col] = t
        layer.writes.sort(key=lambda c: (need[c], c))


def _row_cost(bg, layers, rows):
    """Sum over row counts of the stale fraction of one iteration."""
    total = 0.0
    for count in rows:
        edges = sum(l.degree for l in layers if l.row < count)
        total += stale_reads(layers, count if count < GRAPH[bg][0] else None) / edges
    return total


def search_idles(bg):
    """Place idle slots one at a time where each lowers the row-weighted stale reads most."""
    layers = _ordered(bg, LAYER_ORDER[bg])
    rows = IDLE_ROWS[bg]
    best = _row_cost(bg, layers, rows)
    placed = []
    for _ in range(IDLE_LIMIT):
        choice = None
        for layer in layers:
            for k in range(layer.degree):
                layer.idle_before[k] += 1
                cost = _row_cost(bg, layers, rows)
                layer.idle_before[k] -= 1
                if cost < best - 1e-9 and (choice is None or cost < choice[0]):
                    choice = (cost, layer, k)
        if choice is None:
            break
        best, layer, k = choice
        layer.idle_before[k] += 1
        placed.append((layer.row, k))
    return placed


def _ordered(bg, order):
    layers = _build(bg, order, row_columns(bg))
    for _ in range(3):
        _refine_columns(layers)
    return layers


def _order_cost(bg, order, rows):
    layers = _ordered(bg, order)
    if rows is None:
        return stale_reads(layers)
    total = 0.0
    for count in rows:
        edges = sum(l.degree for l in layers if l.row < count)
        total += stale_reads(layers, count) / edges
    return total


def search_order(bg, steps, seed=5, rows=None, start=None):
    """Anneal the layer order against stale reads.

    Without rows the cost is the stale reads of one iteration with every row
    active, with rows it is the sum of the stale fractions at those row counts.
    """
    rng = random.Random(seed)
    if start is None:
        best_start = None
        for _ in range(8):
            order, _ = _order_layers(bg, rng)
            cost = _order_cost(bg, order, rows)
            if best_start is None or cost < best_start[0]:
                best_start = (cost, order)
        cost, order = best_start
    else:
        order = list(start)
        cost = _order_cost(bg, order, rows)
    best = (cost, order)
    temperature = 4.0 if rows is None else 0.05
    floor = 0.2 if rows is None else 0.002
    for _ in range(steps):
        trial = list(order)
        i, j = sorted(rng.sample(range(len(trial)), 2))
        if rng.random() < 0.5:
            trial[i], trial[j] = trial[j], trial[i]
        else:
            trial[i:j + 1] = reversed(trial[i:j + 1])
        trial_cost = _order_cost(bg, trial, rows)
        if trial_cost <= cost or rng.random() < math.exp((cost - trial_cost) / temperature):
            order, cost = trial, trial_cost
            if cost < best[0]:
                best = (cost, order)
        temperature = max(floor, temperature * 0.997)
    return best[1]


def _fast_stale(order, reads, writes, idles, rows):
    """stale_reads() of one steady iteration, for a schedule held as plain lists."""
    slot = 0
    write_free = -1
    written = {}
    stale = 0
    for iteration in (0, 1):
        for row in order:
            if row >= rows:
                continue
            idle = idles[row]
            for k, col in enumerate(reads[row]):
                slot += idle[k]
                if iteration and written.get(col, -1) >= slot:
                    stale += 1
                slot += 1
            start = max(slot - 1 + WRITE_DELAY, write_free)
            for j, col in enumerate(writes[row]):
                written[col] = start + j
            write_free = start + len(reads[row])
    return stale


def search_schedule(bg, steps, weights, seed=1, temperature=0.05):
    """Anneal the layer order, both column orders and the idle slots together.

    The cost is the weighted sum of the stale fractions at the row counts of
    weights ({rows: weight}). A step swaps or moves a layer, swaps two reads
    or two writes of a layer, or moves or adds an idle slot, up to
    IDLE_LIMIT. It starts from the committed schedule and returns the best
    one found as (order, reads, writes, idles), each but the order by row.
    """
    rng = random.Random(seed)
    layers = _schedule(bg)
    order = [l.row for l in layers]
    reads = {l.row: list(l.reads) for l in layers}
    writes = {l.row: list(l.writes) for l in layers}
    idles = {l.row: list(l.idle_before) for l in layers}
    idle_slots = [(row, k) for row in order for k, n in enumerate(idles[row]) for _ in range(n)]
    edges = {rows: sum(len(reads[r]) for r in order if r < rows) for rows in weights}

    def cost():
        return sum(weight * _fast_stale(order, reads, writes, idles, rows) / edges[rows]
                   for rows, weight in weights.items())

    def copy():
        return (list(order), {r: list(v) for r, v in reads.items()},
                {r: list(v) for r, v in writes.items()}, {r: list(v) for r, v in idles.items()})

    current = cost()
    best = (current, copy())
    floor = temperature / 100
    for step in range(steps):
        heat = temperature * (floor / temperature) ** (step / steps)
        move = rng.random()
        if move < 0.25:
            i, j = rng.sample(range(len(order)), 2)
            order[i], order[j] = order[j], order[i]
            undo = ("swap", i, j)
        elif move < 0.4:
            i, j = rng.sample(range(len(order)), 2)
            order.insert(j, order.pop(i))
            undo = ("move", i, j)
        elif move < 0.8:
            table = reads if move < 0.6 else writes
            row = rng.choice(order)
            i, j = rng.sample(range(len(table[row])), 2)
            table[row][i], table[row][j] = table[row][j], table[row][i]
            undo = ("column", table, row, i, j)
        else:
            source = None
            if idle_slots and (len(idle_slots) == IDLE_LIMIT or rng.random() >= 0.3):
                source = rng.randrange(len(idle_slots))
                old_row, old_k = idle_slots[source]
                idles[old_row][old_k] -= 1
            row = rng.choice(order)
            k = rng.randrange(len(idles[row]))
            idles[row][k] += 1
            undo = ("idle", source, row, k)

        trial = cost()
        if trial <= current or rng.random() < math.exp((current - trial) / heat):
            current = trial
            if undo[0] == "idle":
                _, source, row, k = undo
                if source is None:
                    idle_slots.append((row, k))
                else:
                    idle_slots[source] = (row, k)
            if current < best[0] - 1e-12:
                best = (current, copy())
        elif undo[0] == "swap":
            _, i, j = undo
            order[i], order[j] = order[j], order[i]
        elif undo[0] == "move":
            _, i, j = undo
            order.insert(i, order.pop(j))
        elif undo[0] == "column":
            _, table, row, i, j = undo
            table[row][i], table[row][j] = table[row][j], table[row][i]
        else:
            _, source, row, k = undo
            idles[row][k] -= 1
            if source is not None:
                old_row, old_k = idle_slots[source]
                idles[old_row][old_k] += 1
    return best[1]


@functools.lru_cache(maxsize=None)
def _schedule(bg):
    if bg in COLUMN_ORDERS:
        layers = _build(bg, LAYER_ORDER[bg], row_columns(bg))
        for layer in layers:
            layer.reads, layer.writes = [list(c) for c in COLUMN_ORDERS[bg][layer.row]]
            assert sorted(layer.reads) == sorted(layer.writes) == row_columns(bg)[layer.row]
    else:
        layers = _ordered(bg, LAYER_ORDER[bg])
    by_row = {l.row: l for l in layers}
    for row, k in IDLE_SLOTS[bg]:
        by_row[row].idle_before[k] += 1
    _check(bg, layers)
    return layers


def _check(bg, layers):
    nrows = GRAPH[bg][0]
    edges = sum(l.degree for l in layers)
    assert sum(sum(l.idle_before) for l in layers) <= IDLE_LIMIT
    assert sorted(l.row for l in layers) == list(range(nrows))
    for rows in range(MIN_ROWS, nrows + 1):
        peak, rows_peak, lag, length = _queue_bounds(layers, rows)
        assert peak < QUEUE_DEPTH, (bg, rows, peak)
        assert rows_peak <= ROW_QUEUE_DEPTH, (bg, rows, rows_peak)
        # a window must close before the one after next opens
        assert lag < length, (bg, rows, lag, length)
    assert edges == len(base_graph(bg))


def schedule(bg, variant=None):
    """Ordered layers of base graph bg (1 or 2) as the engine runs them.

    The variant "r2" is a test schedule whose first layers write one column
    in consecutive cycles and another two cycles apart.
    """
    layers = [Layer(l.row, list(l.reads), list(l.writes), list(l.idle_before), dict(l.shifts))
              for l in _schedule(bg)]
    if variant == "r2":
        # an idle slot at the iteration start
        layers[0].idle_before[0] += 1
        # a column written last (or second last) by one layer and first by the next
        start = 0
        for tail in (1, 2):
            for pos in range(start, len(layers) - 1):
                trial = [Layer(l.row, list(l.reads), list(l.writes), list(l.idle_before), l.shifts)
                         for l in layers]
                first, second = trial[pos], trial[pos + 1]
                shared = [c for c in first.reads if c in second.reads]
                if not shared:
                    continue
                col = shared[0]
                first.writes.remove(col)
                first.writes.insert(len(first.writes) + 1 - tail, col)
                second.writes.remove(col)
                second.writes.insert(0, col)
                _, writes, _ = timeline(trial, None, 1)
                cycles = {c for c, _, p, _, w in writes if w == col and p in (pos, pos + 1)}
                if len(cycles) == 2 and max(cycles) - min(cycles) == tail:
                    layers = trial
                    start = pos + 2
                    break
    return layers


def rom_entries(bg, variant=None):
    """Entry ROM rows in read order: (idle, col, k, first, last, write slot, edge, V[8])."""
    entries = []
    edge = 0
    for layer in schedule(bg, variant):
        for k, col in enumerate(layer.reads):
            for _ in range(layer.idle_before[k]):
                entries.append((1, 0, 0, 0, 0, 0, 0, [0] * 8))
            wslot = layer.writes.index(col)
            entries.append((0, col, k, int(k == 0), int(k == layer.degree - 1), wslot, edge,
                            layer.shifts[col]))
            edge += 1
    return entries


def rom_layers(bg, variant=None):
    """Layer ROM rows in layer order: (row, first entry, entries, first edge, degree)."""
    rows = []
    entry = 0
    edge = 0
    for layer in schedule(bg, variant):
        count = layer.degree + sum(layer.idle_before)
        rows.append((layer.row, entry, count, edge, layer.degree))
        entry += count
        edge += layer.degree
    return rows


def _crc_polys():
    return {0: (24, [24, 23, 6, 5, 1, 0]),
            1: (24, [24, 23, 18, 17, 14, 11, 10, 7, 6, 5, 4, 3, 1, 0]),
            2: (16, [16, 12, 5, 0])}


def _xpow_mod(n, degree, taps):
    poly = sum(1 << t for t in taps)
    value = 1
    for _ in range(n):
        value <<= 1
        if value >> degree & 1:
            value ^= poly
    return value


def write_rom(folder=ROM_DIR, variant=None):
    head = "// Generated by model/ldpc_schedule.py, do not edit"
    fields = "{idle, col, pos, first, last, write_slot, edge_index, shifts}"
    out = [head, "module pud_bg_entry_rom (",
            "    input  wire        bg,",
            "    input  wire [ 8:0] addr,",
            "    output reg         idle,",
            "    output reg  [ 6:0] col,",
            "    output reg  [ 4:0] pos,",
            "    output reg         first,",
            "    output reg         last,",
            "    output reg  [ 4:0] write_slot,",
            "    output reg  [ 8:0] edge_index,",
            "    output reg  [71:0] shifts",
            ");", "",
            "  always @* begin",
            f"    {fields} = 101'd0;",
            "    case ({bg, addr})"]
    for bg in (1, 2):
        for n, (idle, col, k, first, last, wslot, edge, vs) in enumerate(rom_entries(bg, variant)):
            v = 0
            for si in range(8):
                v |= vs[si] << (9 * si)
            key = ((bg - 1) << 9) | n
            out.append(f"      10'd{key}: {fields} = {{1'b{idle}, 7'd{col}, 5'd{k}, 1'b{first}, "
                       f"1'b{last}, 5'd{wslot}, 9'd{edge}, 72'h{v:018x}}};")
    out += ["      default: ;", "    endcase", "  end", "", "endmodule"]
    tables = [out]
    fields = "{row, entry, count, edge_index, degree}"
    out = [head, "module pud_bg_layer_rom (",
            "    input  wire       bg,",
            "    input  wire [5:0] addr,",
            "    output reg  [5:0] row,",
            "    output reg  [8:0] entry,",
            "    output reg  [4:0] count,",
            "    output reg  [8:0] edge_index,",
            "    output reg  [4:0] degree",
            ");", "",
            "  always @* begin",
            f"    {fields} = 34'd0;",
            "    case ({bg, addr})"]
    for bg in (1, 2):
        for n, (row, entry, count, edge, degree) in enumerate(rom_layers(bg, variant)):
            key = ((bg - 1) << 6) | n
            out.append(f"      7'd{key}: {fields} = {{6'd{row}, 9'd{entry}, 5'd{count}, 9'd{edge}, "
                       f"5'd{degree}}};")
    out += ["      default: ;", "    endcase", "  end", "", "endmodule"]
    tables.append(out)
    out = [head, "module pud_crc_rom (",
            "    input  wire [ 1:0] crc_sel,",
            "    input  wire [ 8:0] zc,",
            "    output reg  [23:0] step",
            ");", "",
            "  always @* begin",
            "    step = 24'd0;",
            "    case ({crc_sel, zc})"]
    for sel, (degree, taps) in _crc_polys().items():
        for z in lifting_sizes():
            out.append(f"      11'd{(sel << 9) | z}: step = 24'h{_xpow_mod(z, degree, taps):06x};")
    out += ["      default: ;", "    endcase", "  end", "", "endmodule"]
    tables.append(out)
    for name, lines in zip(ROM_FILES, tables):
        with open(os.path.join(folder, name), "w") as f:
            f.write("\n".join(lines) + "\n")


def schedule_constants(bg, found):
    """Source text of LAYER_ORDER, IDLE_SLOTS and COLUMN_ORDERS entries for a search result."""
    order, reads, writes, idles = found
    slots = [(row, k) for row in order for k, n in enumerate(idles[row]) for _ in range(n)]
    lines = [f"LAYER_ORDER[{bg}] = {order}", f"IDLE_SLOTS[{bg}] = {slots}",
             f"COLUMN_ORDERS[{bg}] = {{"]
    for row in sorted(order):
        lines.append(f"    {row}: ({reads[row]}, {writes[row]}),")
    lines.append("}")
    return "\n".join(lines)


def summary():
    lines = []
    for bg in (1, 2):
        layers = schedule(bg)
        edges = sum(l.degree for l in layers)
        idles = sum(sum(l.idle_before) for l in layers)
        peak, rows_peak, lag, length = _queue_bounds(layers, None)
        lines.append(f"BG{bg}: edges {edges}, idle slots {idles}, slots per iteration {length}, "
                     f"stale reads per iteration {stale_reads(layers)}, queue peak {peak}, "
                     f"rows waiting {rows_peak}, "
                     f"write lag {lag}, order {[l.row for l in layers]}")
    return "\n".join(lines)


if __name__ == "__main__":
    args = sys.argv[1:]
    if args and args[0] == "--summary":
        print(summary())
    elif args and args[0] == "--idles":
        print(search_idles(int(args[1])))
    elif args and args[0] == "--joint":
        weights = {int(r): float(w) for r, w in (p.split(":") for p in args[3].split(","))}
        seed = int(args[4]) if len(args) > 4 else 1
        print(schedule_constants(int(args[1]), search_schedule(int(args[1]), int(args[2]), weights, seed)))
    elif args and args[0] == "--search":
        rows = [int(r) for r in args[3].split(",")] if len(args) > 3 else None
        seed = int(args[4]) if len(args) > 4 else 5
        print(search_order(int(args[1]), int(args[2]), seed=seed, rows=rows))
    else:
        variant = None
        if args and args[0] == "--variant":
            variant = args[1]
            args = args[2:]
        write_rom(args[0] if args else ROM_DIR, variant)

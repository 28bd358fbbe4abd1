"""4-bit HARQ storage: companding, line packing and the combine of a 4-bit region."""

import numpy as np

# Magnitudes of code indices 1 to 7, as the interface chapter's level table
LEVELS = (3, 6, 9, 12, 42, 72, 102)

CB_STRIDE = 12800
LINE_CODES = 64
HALF_LINE_VALUES = 32
SIGN = 8

# Level sets that the table was chosen from (see the HARQ chapter)
CANDIDATES = {
    "uniform": (15, 30, 45, 60, 75, 90, 105),
    "uniform-short": (3, 6, 9, 12, 15, 18, 21),
    "two-slope": (3, 6, 9, 12, 42, 72, 102),
    "geometric": (2, 4, 8, 15, 29, 56, 110),
    "geometric-1.6": (4, 10, 18, 30, 48, 76, 120),
}


def thresholds(levels=LEVELS):
    """Doubled decision points between neighbouring magnitudes, 0 included."""
    magnitudes = np.array((0,) + tuple(levels), dtype=np.int64)
    return magnitudes[:-1] + magnitudes[1:]


def compress(values, levels=LEVELS):
    """Codes of soft values: the nearest level, ties to the smaller one."""
    values = np.asarray(values, dtype=np.int64)
    index = np.searchsorted(thresholds(levels), 2 * np.abs(values), side="left")
    sign = np.where((values < 0) & (index > 0), SIGN, 0)
    return (sign | index).astype(np.int64)


def expand(codes, levels=LEVELS):
    """Soft values of codes; a negative zero reads as 0."""
    codes = np.asarray(codes, dtype=np.int64)
    magnitudes = np.array((0,) + tuple(levels), dtype=np.int64)
    value = magnitudes[codes & 7]
    return np.where(codes & SIGN, -value, value)


def pack_line(codes):
    """64 codes to the 32 signed byte lanes of a memory line."""
    codes = np.asarray(codes, dtype=np.int64).reshape(HALF_LINE_VALUES, 2)
    byte = codes[:, 0] | codes[:, 1] << 4
    return np.where(byte >= 128, byte - 256, byte)


def unpack_line(lanes):
    """32 byte lanes of a memory line to its 64 codes."""
    byte = np.asarray(lanes, dtype=np.int64) & 0xFF
    return np.stack([byte & 0xF, byte >> 4], axis=1).reshape(-1)


def memory_lines(p):
    return -(-p.nf_len // LINE_CODES)


def random_region(rng, p, count):
    """Old contents of the 4-bit lines of one block, codes past Ncb - F as 0."""
    lines = []
    for line in range(count):
        codes = rng.integers(0, 16, LINE_CODES)
        pad = LINE_CODES * (line + 1) - p.nf_len
        if pad > 0:
            codes[LINE_CODES - pad:] = 0
        lines.append(pack_line(codes))
    return lines


def combine_block(memory, base, p, new, touched, combine, read_errors, dropped_writes,
                  burst_lines, levels=LEVELS):
    """Update one block's 4-bit region and return the engine input.

    The half lines of a combining job that the transmission did not reach
    keep their memory contents, as their strobes are off.
    """
    count = memory_lines(p)
    padded = np.zeros(count * LINE_CODES, dtype=np.int64)
    padded[:p.nf_len] = new
    if combine:
        zero = np.zeros(HALF_LINE_VALUES, dtype=np.int64)
        old = np.concatenate([
            unpack_line(zero if base + 32 * line in read_errors else memory.get(base + 32 * line, zero))
            for line in range(count)
        ])
        total = np.clip(expand(old, levels) + padded, -127, 127)
        total[p.nf_len:] = 0
    else:
        total = padded
    codes = compress(total, levels)

    for line in range(count):
        burst = base + 32 * burst_lines * (line // burst_lines)
        if burst in dropped_writes:
            continue
        address = base + 32 * line
        packed = pack_line(codes[LINE_CODES * line:LINE_CODES * (line + 1)])
        if not combine:
            memory[address] = packed
            continue
        halves = [h for h in (2 * line, 2 * line + 1) if h < len(touched) and touched[h]]
        if not halves:
            continue
        kept = np.asarray(memory.get(address, np.zeros(32, dtype=np.int64)), dtype=np.int64).copy()
        for half in halves:
            low = 16 * (half - 2 * line)
            kept[low:low + 16] = packed[low:low + 16]
        memory[address] = kept
    return total[:p.nf_len].copy()


def written_bursts(p, touched, combine, burst_lines):
    """Burst indices of one block that a job writes back."""
    count = -(-memory_lines(p) // burst_lines)
    if not combine:
        return list(range(count))
    span = 2 * burst_lines
    return [b for b in range(count) if np.any(touched[span * b:span * (b + 1)])]


def image_values(memory, base, p, levels=LEVELS):
    """Soft values that a 4-bit region holds, for reports and tests."""
    count = memory_lines(p)
    zero = np.zeros(HALF_LINE_VALUES, dtype=np.int64)
    codes = np.concatenate([unpack_line(memory.get(base + 32 * line, zero)) for line in range(count)])
    return expand(codes[:p.nf_len], levels)


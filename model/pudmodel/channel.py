"""Scrambling, modulation, AWGN, max-log demapping and LLR quantization."""

import numpy as np

from . import nrcore
from .coding import PLACEHOLDER_Y

DEFAULT_LLR_SCALE = 2.0


def scramble(g_bits, c_init):
    """38.211, 6.3.1.1 with the placeholder rules of the UCI small blocks."""
    g_bits = np.asarray(g_bits, dtype=np.int8)
    c = nrcore.gold_sequence(c_init, g_bits.size)
    out = np.where(g_bits < 2, g_bits ^ c, 1).astype(np.uint8)
    for i in np.nonzero(g_bits == PLACEHOLDER_Y)[0]:
        out[i] = out[i - 1]
    return out, c


_SCALE = {2: 1 / np.sqrt(2), 4: 1 / np.sqrt(10), 6: 1 / np.sqrt(42), 8: 1 / np.sqrt(170)}


def _axis_value(bits):
    """Amplitude of one axis from its bits (b0, b2, b4, ... of the symbol)."""
    bits = np.asarray(bits, dtype=np.float64)
    value = 1.0 - 2 * bits[..., -1]
    for index in range(bits.shape[-1] - 2, -1, -1):
        value = (1 - 2 * bits[..., index]) * (2 ** (bits.shape[-1] - 1 - index) - value)
    return value


def modulate(bits, qm):
    bits = np.asarray(bits, dtype=np.uint8)
    if qm == 1:
        index = np.arange(bits.size)
        base = (1 - 2 * bits.astype(np.float64)) * (1 + 1j) / np.sqrt(2)
        return base * np.exp(1j * np.pi / 2 * (index % 2))
    groups = bits.reshape(-1, qm)
    real = _axis_value(groups[:, 0::2])
    imag = _axis_value(groups[:, 1::2])
    return (real + 1j * imag) * _SCALE[qm]


def add_noise(symbols, snr_db, rng):
    n0 = 10 ** (-snr_db / 10)
    noise = rng.normal(scale=np.sqrt(n0 / 2), size=(symbols.size, 2))
    return symbols + noise[:, 0] + 1j * noise[:, 1], n0


def demap(received, qm, n0):
    """Max-log LLRs, positive for bit 0."""
    if qm == 1:
        index = np.arange(received.size)
        derotated = received * np.exp(-1j * np.pi / 2 * (index % 2))
        metric = np.real(derotated * (1 - 1j)) / np.sqrt(2) * 2
        return 2 * metric / n0
    half = qm // 2
    patterns = np.arange(1 << half)
    pattern_bits = (patterns[:, None] >> (half - 1 - np.arange(half))[None, :]) & 1
    levels = _axis_value(pattern_bits) * _SCALE[qm]
    llrs = np.zeros((received.size, qm))
    for axis, values in ((0, received.real), (1, received.imag)):
        dist = (values[:, None] - levels[None, :]) ** 2
        for bit in range(half):
            zero = dist[:, pattern_bits[:, bit] == 0].min(axis=1)
            one = dist[:, pattern_bits[:, bit] == 1].min(axis=1)
            llrs[:, 2 * bit + axis] = (one - zero) / n0
    return llrs.reshape(-1)


def quantize(llrs, scale=DEFAULT_LLR_SCALE):
    return np.clip(np.rint(np.asarray(llrs) * scale), -128, 127).astype(np.int64)

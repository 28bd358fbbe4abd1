import numpy as np
import pytest
from py3gpp import nrSymbolDemodulate, nrSymbolModulate

from pudmodel import channel, coding

NAMES = {1: "pi/2-BPSK", 2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}


@pytest.mark.parametrize("qm", [1, 2, 4, 6, 8])
def test_modulation_matches_py3gpp(qm):
    bits = np.random.default_rng(qm).integers(0, 2, 240 * qm)
    ours = channel.modulate(bits, qm)
    ref = np.array(nrSymbolModulate(bits.astype(int), NAMES[qm]))
    assert np.allclose(ours, ref)


@pytest.mark.parametrize("qm", [1, 2, 4, 6, 8])
def test_demapper_signs_without_noise(qm):
    bits = np.random.default_rng(qm + 10).integers(0, 2, 240 * qm)
    llr = channel.demap(channel.modulate(bits, qm), qm, 0.5)
    assert np.array_equal(llr > 0, bits == 0)


@pytest.mark.parametrize("qm", [2, 4])
def test_demapper_against_py3gpp_where_its_formula_is_exact(qm):
    rng = np.random.default_rng(qm)
    bits = rng.integers(0, 2, 200 * qm)
    received, n0 = channel.add_noise(channel.modulate(bits, qm), 12.0, rng)
    ours = channel.demap(received, qm, n0)
    ref = nrSymbolDemodulate(received, NAMES[qm], nVar=n0)
    # py3gpp's 16QAM formula is exact max-log only for the amplitude bits
    exact = slice(None) if qm == 2 else np.arange(ours.size) % 4 >= 2
    ratio = ours[exact] / ref[exact]
    assert np.allclose(ratio, ratio[0])


def test_scrambling_placeholders():
    c_init = 12345
    seq = np.array([1, coding.PLACEHOLDER_Y, coding.PLACEHOLDER_X, coding.PLACEHOLDER_X, 0, 1], dtype=np.int8)
    out, c = channel.scramble(seq, c_init)
    assert out[0] == 1 ^ c[0] and out[1] == out[0]
    assert out[2] == 1 and out[3] == 1
    assert out[4] == c[4] and out[5] == 1 ^ c[5]


def test_quantizer_keeps_minus_128():
    q = channel.quantize(np.array([-1000.0, -64.2, 0.2, 63.8, 1000.0]), 2.0)
    assert q.tolist() == [-128, -128, 0, 127, 127]

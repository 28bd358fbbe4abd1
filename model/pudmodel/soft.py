"""Soft output packets of jobs with SOFT."""

from dataclasses import dataclass, field

import numpy as np

from . import governor

LINE_VALUES = 32

# tuser of m_axis_soft
USER_CB = 16
USER_LAST_CB = 24
USER_ABORT = 25
USER_DIGITS = 7
KEEP_ALL = 0xFFFFFFFF


def _decoder():
    return governor._decoder()


@dataclass
class SoftBlock:
    values: np.ndarray
    changed: np.ndarray
    iterations: int
    stop: int
    known: bool = True


@dataclass
class SoftJob:
    blocks: list = field(default_factory=list)


def block_values(values, p, r, iterations, iter_limit, offset):
    """Soft values of block `r` after `iterations` iterations, and the
    non-filler indices whose sign changed after the syndrome window closed."""
    out = _decoder().soft_output(
        np.asarray(values, dtype=np.int8), p.bg, p.zc, p.kp, p.f, p.ncb, p.rows[r],
        iterations, iter_limit, offset,
    )
    return out.values, out.changed


def lines(values):
    """The HARQ image layout: 32 values a line, zeros past the end."""
    values = np.asarray(values, dtype=np.int64)
    count = -(-values.size // LINE_VALUES)
    padded = np.zeros(count * LINE_VALUES, dtype=np.int64)
    padded[:values.size] = values
    return padded.reshape(count, LINE_VALUES)


def user(tag, cb, last_cb, abort=False):
    return (tag & 0xFFFF) | (cb & 0xFF) << USER_CB | int(last_cb) << USER_LAST_CB | int(abort) << USER_ABORT


def packet_beats(tag, cb, last_cb, values):
    from .vectors import lanes_to_int
    rows = lines(values)
    tuser = user(tag, cb, last_cb)
    return [(tuser, int(i == len(rows) - 1), KEEP_ALL, lanes_to_int(row, 8)) for i, row in enumerate(rows)]


def has_packets(desc, result):
    """A job with SOFT and a TB packet gets a soft packet per code block."""
    return bool(desc.soft) and result.tb_bits is not None


def apply(session):
    """Soft values of every block of the SOFT jobs, at the iterations that
    the decoder (or the governor's outcome) gives each block. A governed
    block whose outcome the vectors cannot foresee is marked unknown, and
    its values are left to the post-check."""
    for job in session.jobs:
        res = job.result
        if not has_packets(job.desc, res):
            continue
        p = res.setup.ulsch
        gov = getattr(res, "gov", None)
        known = gov is None or gov.predicted
        soft = SoftJob()
        for r, (values, block) in enumerate(zip(res.engine_inputs, res.decoded)):
            numbers, changed = block_values(values, p, r, block.iterations, job.desc.iter_limit,
                                            job.desc.offset)
            soft.blocks.append(SoftBlock(numbers, changed, block.iterations, block.stop, known))
        res.soft = soft


def count(session):
    """STAT_SOFT after the run: every packet sent whole."""
    return sum(len(job.result.soft.blocks) for job in session.jobs if getattr(job.result, "soft", None))


def beats_and_masks(session):
    """Every expected beat of m_axis_soft in order, and its data mask."""
    beats = []
    masks = []
    for job in session.jobs:
        soft = getattr(job.result, "soft", None)
        if soft is None:
            continue
        for r, block in enumerate(soft.blocks):
            packet = packet_beats(job.desc.tag, r, r == len(soft.blocks) - 1, block.values)
            beats.extend(packet)
            masks.extend([(1 << 256) - 1 if block.known else 0] * len(packet))
    return beats, masks


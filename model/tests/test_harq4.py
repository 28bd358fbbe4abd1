import os
import re

import numpy as np
import pytest

from pudmodel import descriptor, harq4, mix, nrcore, receiver, session, vectors

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


# Plain definitions from the interface chapter, value by value


def nearest_code(value, levels):
    magnitudes = (0,) + tuple(levels)
    best = 0
    for index, level in enumerate(magnitudes):
        # strictly nearer only, so a tie keeps the smaller magnitude
        if abs(abs(value) - level) < abs(abs(value) - magnitudes[best]):
            best = index
    if abs(value) > magnitudes[-1]:
        best = 7
    return best | (8 if value < 0 and best else 0)


def code_value(code, levels):
    magnitude = ((0,) + tuple(levels))[code & 7]
    return -magnitude if code & 8 else magnitude


ALL_TABLES = [harq4.LEVELS] + list(harq4.CANDIDATES.values())


@pytest.mark.parametrize("levels", ALL_TABLES)
def test_compress_is_nearest_level(levels):
    values = np.arange(-127, 128)
    codes = harq4.compress(values, levels)
    assert codes.tolist() == [nearest_code(int(v), levels) for v in values]
    assert 8 not in codes.tolist()


@pytest.mark.parametrize("levels", ALL_TABLES)
def test_expand_every_code(levels):
    codes = np.arange(16)
    assert harq4.expand(codes, levels).tolist() == [code_value(int(c), levels) for c in codes]
    assert harq4.expand(np.array([8]), levels).tolist() == [0]


def test_ties_and_saturation():
    levels = harq4.LEVELS
    for low, high in zip((0,) + levels[:-1], levels):
        if (low + high) % 2 == 0:
            middle = (low + high) // 2
            assert harq4.expand(harq4.compress([middle, -middle])).tolist() == [low, -low]
    assert harq4.compress([127, -127, levels[-1] + 1]).tolist() == [7, 15, 7]
    assert harq4.compress([0]).tolist() == [0]


def test_levels_agree_with_the_shared_definitions():
    text = open(os.path.join(ROOT, "rtl", "include", "pud_defs.vh")).read()
    found = {int(i): int(v) for i, v in re.findall(r"`define\s+PUD_H4_LEVEL(\d)\s+7'd(\d+)", text)}
    assert found == {i + 1: v for i, v in enumerate(harq4.LEVELS)}
    assert re.search(r"`define\s+PUD_H4_CODES\s+64\b", text)

    chapter = open(os.path.join(ROOT, "doc", "interface.rst")).read()
    match = re.search(r"^index\s+1\s+2\s+3\s+4\s+5\s+6\s+7\s*\n=.*\n^value\s+([\d ]+)$", chapter, re.M)
    assert match, "level table missing from the interface chapter"
    assert tuple(int(v) for v in match.group(1).split()) == harq4.LEVELS


def test_levels_increase_within_range():
    for levels in ALL_TABLES:
        assert len(levels) == 7
        assert all(0 < a < b for a, b in zip(levels, levels[1:]))
        assert levels[-1] <= 127


def test_line_layout():
    rng = np.random.default_rng(3)
    codes = rng.integers(0, 16, 64)
    lanes = harq4.pack_line(codes)
    word = vectors.lanes_to_int(lanes, 8)
    for i in range(64):
        assert (word >> (4 * i)) & 0xF == codes[i]
    assert np.array_equal(harq4.unpack_line(lanes), codes)
    assert lanes.min() >= -128 and lanes.max() <= 127


def test_descriptor_flag():
    desc = descriptor.Descriptor(tag=1, a=100, bg=2, qm=2, nl=1, rv=0, harq4=True)
    words = descriptor.pack(desc)
    assert words[0] >> 21 & 1 == 1
    assert descriptor.unpack(words).harq4
    desc.harq4 = False
    assert descriptor.pack(desc)[0] >> 21 & 1 == 0


def test_region_layout():
    desc = descriptor.Descriptor(tag=1, a=8000, bg=1, qm=2, nl=1, rv=0, harq_base=0x10_0000_0000,
                                 process=2, proc_stride=3 * 12800, harq4=True)
    assert receiver.block_address(desc, 2) == 0x10_0000_0000 + 2 * 3 * 12800 + 2 * 12800
    desc.harq4 = False
    assert receiver.block_address(desc, 2) == 0x10_0000_0000 + 2 * 3 * 12800 + 2 * 25600
    p = nrcore.ulsch_params(8448 - 24, 1, 0, 25344, 2, 1)
    desc.harq4 = True
    assert p.nf_len == 25344
    assert receiver.memory_lines(desc, p) == 396 == p.nlines // 2


# Expected memory of a run, worked out line by line from the jobs' own
# recovered values and the memory before the run


def expected_memory(sess):
    memory = {a: np.asarray(v, dtype=np.int64).copy() for a, v in sess.memory_before.items()}
    for job in sess.jobs:
        desc = job.desc
        p = job.result.setup.ulsch
        if p is None:
            continue
        for r, (new, touched) in enumerate(job.result.blocks):
            base = receiver.block_address(desc, r)
            if not desc.harq4:
                continue
            for line in range(-(-p.nf_len // 64)):
                address = base + 32 * line
                old = memory[address]
                codes = [int(old[k // 2]) >> (4 * (k % 2)) & 0xF for k in range(64)]
                for k in range(64):
                    position = 64 * line + k
                    half = 2 * line + k // 32
                    if position >= p.nf_len:
                        if not desc.combine:
                            codes[k] = 0
                        elif half < len(touched) and touched[half]:
                            codes[k] = 0
                        continue
                    value = int(new[position])
                    if desc.combine:
                        if not touched[half]:
                            continue
                        value = max(-127, min(127, value + code_value(codes[k], harq4.LEVELS)))
                    codes[k] = nearest_code(value, harq4.LEVELS)
                lanes = [codes[2 * i] | codes[2 * i + 1] << 4 for i in range(32)]
                memory[address] = np.array([b - 256 if b >= 128 else b for b in lanes])
    return memory


def run(**kwargs):
    settings = dict(snr=4.0, seed=5, bg=2, zc=20, qm=2, layers=1, decode=True)
    settings.update(kwargs)
    return session.build(session.Settings(**settings))


@pytest.mark.parametrize("options", [
    dict(jobs=4, rv_seq=[0, 2, 3, 1], harq4=True),
    dict(jobs=2, rv_seq=[0, 0], qm_seq=[2, 4], harq4=True),
    dict(jobs=3, combine_seq=[1, 1, 1], rv_seq=[0, 2, 3], harq4=True),
    dict(jobs=2, rv_seq=[0, 2], harq4=True, bg=1, zc=384, qm=4, snr=8.0, decode=False),
])
def test_memory_after_4bit_run(options):
    sess = run(**options)
    assert all(job.desc.harq4 for job in sess.jobs)
    expected = expected_memory(sess)
    assert sorted(expected) == sorted(sess.memory_after)
    for address in expected:
        assert np.array_equal(expected[address], sess.memory_after[address]), hex(address)


def test_engine_input_is_the_expanded_sum():
    sess = run(jobs=2, rv_seq=[0, 2], harq4=True, seed=8)
    first, second = sess.jobs
    p = first.result.setup.ulsch
    new0 = first.result.blocks[0][0]
    assert np.array_equal(first.result.engine_inputs[0], new0)
    stored = harq4.expand(harq4.compress(new0))
    new1 = second.result.blocks[0][0]
    assert np.array_equal(second.result.engine_inputs[0], np.clip(stored + new1, -127, 127))
    assert len(new1) == p.nf_len


def test_half_line_strobes_keep_old_codes():
    # a short retransmission reaches few half lines of a long buffer
    sess = run(jobs=2, rv_seq=[0, 2], harq4=True, bg=2, zc=52, prb=1, symbols=6, hops=1, snr=10.0)
    second = sess.jobs[1]
    touched = second.result.blocks[0][1]
    assert touched.any() and not touched.all()
    base = receiver.block_address(second.desc, 0)
    after_first = run(jobs=1, rv_seq=[0], harq4=True, bg=2, zc=52, prb=1, symbols=6, hops=1,
                      snr=10.0).memory_after
    for half in np.nonzero(~touched)[0]:
        address = base + 32 * (half // 2)
        low = 16 * (half % 2)
        assert np.array_equal(sess.memory_after[address][low:low + 16], after_first[address][low:low + 16])


def test_written_bursts_4bit():
    sess = run(jobs=2, rv_seq=[0, 2], harq4=True, bg=1, zc=384, qm=4, snr=8.0, decode=False, prb=20)
    first, second = sess.jobs
    p = first.result.setup.ulsch
    base = receiver.block_address(first.desc, 0)
    lines = -(-p.nf_len // 64)
    assert first.result.writes == [base + 512 * b for b in range(-(-lines // 16))]
    touched = second.result.blocks[0][1]
    bursts = sorted({half // 32 for half in np.nonzero(touched)[0]})
    assert second.result.writes == [base + 512 * b for b in bursts]
    assert len(bursts) < -(-lines // 16)


def test_stride_and_interleaved_formats():
    sess = run(jobs=4, process_seq=[0, 1], combine_seq=[0, 0, 1, 1], rv_seq=[0, 0, 2, 2], harq4_seq=[0, 1])
    assert [job.desc.harq4 for job in sess.jobs] == [False, True, False, True]
    assert sess.jobs[0].desc.proc_stride == nrcore.HARQ_CB_STRIDE
    expected = expected_memory(sess)
    narrow = {receiver.block_address(job.desc, 0) for job in sess.jobs if job.desc.harq4}
    for address, values in sess.memory_after.items():
        if any(0 <= address - base < 12800 for base in narrow):
            assert np.array_equal(values, expected[address])
    # the 8-bit process holds the saturated sum of its two transmissions
    wide = [job for job in sess.jobs if not job.desc.harq4]
    total = np.clip(wide[0].result.blocks[0][0] + wide[1].result.blocks[0][0], -127, 127)
    assert np.array_equal(wide[1].result.engine_inputs[0], total)
    alone = run(jobs=4, harq4=True, process_seq=[0, 1], combine_seq=[0, 0, 1, 1], rv_seq=[0, 0, 2, 2])
    assert alone.jobs[0].desc.proc_stride == harq4.CB_STRIDE


def test_wrong_format_reads_bytes_as_codes():
    sess = run(jobs=2, combine_seq=[0, 1], rv_seq=[0, 2], harq4_seq=[0, 1])
    wide, narrow = sess.jobs
    assert receiver.block_address(wide.desc, 0) == receiver.block_address(narrow.desc, 0)
    base = receiver.block_address(narrow.desc, 0)
    p = narrow.result.setup.ulsch
    before = {}
    written = wide.result.engine_inputs[0]
    padded = np.zeros(32 * p.nlines, dtype=np.int64)
    padded[:p.nf_len] = written
    for line in range(p.nlines):
        before[base + 32 * line] = padded[32 * line:32 * line + 32]
    old = np.concatenate([harq4.unpack_line(before[base + 32 * line]) for line in range(-(-p.nf_len // 64))])
    expected = np.clip(harq4.expand(old[:p.nf_len]) + narrow.result.blocks[0][0], -127, 127)
    assert np.array_equal(narrow.result.engine_inputs[0], expected)
    assert not narrow.result.record[0] >> 16 & 0xFF


def test_decodes_after_four_transmissions():
    sess = run(jobs=4, rv_seq=[0, 2, 3, 1], harq4=True, snr=1.0, seed=2)
    assert sess.decoded, sess.decode_error
    last = sess.jobs[-1]
    assert last.result.status & 1
    assert np.array_equal(last.result.tb_bits, last.tb_bits)


def test_random_mix_keeps_the_format_of_a_tb():
    run_mix = mix.build(1, 48, decode=False)
    formats = {}
    flags = []
    for job in run_mix.jobs:
        if job.result.setup.ulsch is None or job.tb_id < 0:
            continue
        flags.append(job.desc.harq4)
        formats.setdefault(job.tb_id, set()).add(job.desc.harq4)
    assert all(len(f) == 1 for f in formats.values())
    assert any(flags) and not all(flags)


def test_random_mix_jobs_do_not_depend_on_the_format_draw(monkeypatch):
    # the format comes from a generator of its own, so a mix without any
    # 4-bit process has the same descriptors apart from the flag
    drawn = mix.build(2, 24, decode=False)
    monkeypatch.setattr(mix, "HARQ4_SHARE", 0.0)
    plain = mix.build(2, 24, decode=False)
    assert any(job.desc.harq4 for job in drawn.jobs)
    assert not any(job.desc.harq4 for job in plain.jobs)
    for with_flag, without in zip(drawn.jobs, plain.jobs):
        words = descriptor.pack(with_flag.desc)
        words[0] &= ~(1 << 21)
        assert words == descriptor.pack(without.desc)
        assert np.array_equal(with_flag.llrs, without.llrs)

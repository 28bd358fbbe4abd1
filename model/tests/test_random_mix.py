"""The random job mix: repeatable, valid, and covering the drawn ranges on the CI seeds."""

import numpy as np
import pytest

from pudmodel import mix, receiver
from pudmodel.descriptor import MAGIC

CI_SEEDS = (1, 2, 3)
CI_JOBS = 48


@pytest.fixture(scope="module")
def runs():
    return [mix.build(seed, CI_JOBS) for seed in CI_SEEDS]


def test_same_seed_gives_the_same_run():
    first = mix.build(11, 6, decode=False)
    second = mix.build(11, 6, decode=False)
    assert [job.desc for job in first.jobs] == [job.desc for job in second.jobs]
    assert all(np.array_equal(a.llrs, b.llrs) for a, b in zip(first.jobs, second.jobs))


def test_every_job_is_valid_or_rejected_on_purpose(runs):
    for run in runs:
        assert len(run.jobs) == CI_JOBS
        assert run.decoded
        for index, job in enumerate(run.jobs):
            rejected = receiver.derive(job.desc).errors != 0
            assert rejected == (index in run.settings.bad_desc)
            assert job.desc.symbols


def test_ci_seeds_cover_the_drawn_ranges(runs):
    seen = {key: set() for key in ("bg", "set", "zc_min", "zc", "c", "nref", "qm", "nl", "hops", "symbols",
                                   "rv", "combine", "process", "ue", "ack", "csi1", "csi2", "iter",
                                   "es", "offset", "crc_fail", "part1", "uci_only", "qm_change",
                                   "reject", "frame", "harq_error")}
    for run in runs:
        last_qm = {}
        for index, job in enumerate(run.jobs):
            d = job.desc
            setup = receiver.derive(d)
            seen["qm"].add(d.qm)
            seen["nl"].add(d.nl)
            seen["hops"].add(any(sym.hop for sym in d.symbols))
            seen["symbols"].add(len(d.symbols))
            seen["part1"].add(d.part1)
            for name, o in (("ack", d.o_ack), ("csi1", d.o_csi1), ("csi2", d.o_csi2)):
                if o == 0:
                    seen[name].add("none")
                elif o <= 2:
                    seen[name].add(o)
                elif o <= 11:
                    seen[name].add("rm")
                else:
                    u = setup.uci.get(name) if not setup.errors else None
                    seen[name].add("polar2" if u is not None and u.segments == 2 else "polar")
            if d.magic != MAGIC or setup.errors:
                seen["reject"].add(True)
                continue
            seen["iter"].add(d.iter_limit)
            seen["offset"].add(d.offset)
            seen["es"].add((d.es_syn, d.es_crc))
            if d.a == 0:
                seen["uci_only"].add(True)
                continue
            if d.part1:
                continue
            p = setup.ulsch
            seen["bg"].add(d.bg)
            seen["set"].add(p.ils)
            seen["zc"].add(p.zc)
            seen["zc_min"].add((d.bg, p.zc))
            seen["c"].add(min(p.c, 2))
            seen["nref"].add(d.nref != 0)
            seen["rv"].add(d.rv)
            seen["combine"].add(d.combine)
            seen["process"].add(d.process)
            seen["ue"].add(d.harq_base)
            key = (d.harq_base, d.process)
            if d.combine and key in last_qm and last_qm[key] != d.qm:
                seen["qm_change"].add(True)
            last_qm[key] = d.qm
            if job.result.tb_bits is not None and not job.result.status & 1:
                seen["crc_fail"].add(True)
        seen["frame"].update(kind for _, kind, _ in run.settings.frame_errors)
        if run.read_errors:
            seen["harq_error"].add(True)

    assert seen["bg"] == {1, 2}
    assert seen["set"] == set(range(8))
    assert {(1, 2), (2, 3)} <= seen["zc_min"]
    assert 384 in seen["zc"]
    assert seen["c"] == {1, 2}
    assert seen["nref"] == {False, True}
    assert seen["qm"] == {1, 2, 4, 6, 8}
    assert seen["nl"] == {1, 2, 3, 4}
    assert seen["hops"] == {False, True}
    assert 1 in seen["symbols"] and max(seen["symbols"]) >= 12
    assert seen["rv"] == {0, 1, 2, 3}
    assert seen["combine"] == {False, True}
    assert len(seen["process"]) >= 8 and len(seen["ue"]) == mix.UES
    assert seen["ack"] >= {"none", 1, 2, "rm", "polar"}
    assert seen["csi1"] >= {"none", "rm", "polar", "polar2"}
    assert seen["csi2"] >= {"none", "rm", "polar"}
    assert min(seen["iter"]) == 1 and max(seen["iter"]) >= 16
    assert seen["es"] >= {(True, True), (False, True), (True, False)}
    assert len(seen["offset"]) >= 3
    for key in ("crc_fail", "part1", "uci_only", "qm_change", "reject", "harq_error"):
        assert True in seen[key], key
    assert len(seen["frame"]) >= 3


@pytest.fixture(scope="module")
def error_runs():
    return [mix.build(seed, CI_JOBS, decode=False, axi_errors=True) for seed in (1, 2)]


def test_axi_errors_leave_the_jobs_of_the_run(runs, error_runs):
    for plain, run in zip(runs, error_runs):
        assert [job.desc for job in plain.jobs] == [job.desc for job in run.jobs]
        assert plain.settings.frame_errors == run.settings.frame_errors
        assert plain.settings.bad_desc == run.settings.bad_desc
        assert all(np.array_equal(a[3], b[3]) for a, b in zip(plain.streams[16], run.streams[16]))


def test_axi_errors_of_the_ci_seeds(error_runs):
    kinds = set()
    for run in error_runs:
        assert run.jobs[-1].result.record[0] >> 16 & 0xFF == 0
        other = set(run.settings.bad_desc) | {e[0] for e in run.settings.frame_errors}
        for e in run.settings.axi_errors:
            assert e.job not in other and e.job < len(run.jobs) - 1
            kinds.add((e.kind, e.resp))
            flags = run.jobs[e.job].result.record[0] >> 16 & 0xFF
            bit = receiver.ERR_DESC_AXI if e.kind == "desc" else receiver.ERR_HARQ_AXI
            assert flags == 1 << bit
        assert dict(run.statistics())["axi_err"] == len(run.axi_errors)
    assert kinds == {(kind, resp) for kind in ("desc", "harq-read", "harq-write")
                     for resp in (receiver.RESP_SLVERR, receiver.RESP_DECERR)}


def test_error_mixes_fail_first_beats(error_runs):
    for run in error_runs:
        first = {e.job for e in run.settings.axi_errors if e.kind == "desc" and e.index == 0}
        later = {e.job for e in run.settings.axi_errors if e.kind == "desc"} - first
        assert first and later
        for index in first:
            assert run.jobs[index].result.record[0] == 1 << 16 + receiver.ERR_DESC_AXI
        for index in later:
            word = run.jobs[index].result.record[0]
            assert word & 0xFFFF == run.jobs[index].desc.tag
            assert word >> 26 & 1 == int(run.jobs[index].desc.part1)


def test_every_record_carries_its_ring_index(runs, error_runs):
    for run in runs + error_runs:
        assert [job.result.record[3] for job in run.jobs] == list(range(len(run.jobs)))

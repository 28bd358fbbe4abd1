"""The random mix with URGENT jobs: every URGENT job overtakes, and no expected value depends on which
blocks park."""

import pytest

from pudmodel import mix, preempt, receiver

SEEDS = (1, 2)
JOBS = 48
SHARE = 0.125


def process_base(desc):
    return desc.harq_base + desc.process * desc.proc_stride


@pytest.fixture(scope="module")
def runs():
    return [mix.build(seed, JOBS, decode=False, axi_errors=True, urgent_share=SHARE) for seed in SEEDS]


def test_no_urgent_job_without_the_option():
    run = mix.build(1, 12, decode=False)
    assert not any(job.desc.urgent for job in run.jobs)


def test_every_urgent_job_overtakes(runs):
    for run in runs:
        bases = [process_base(job.desc) for job in run.jobs]
        urgent = [index for index, job in enumerate(run.jobs) if job.desc.urgent]
        assert len(urgent) >= 3
        assert any(preempt.has_blocks(run.jobs[index]) for index in urgent)
        for index in urgent:
            for j in range(max(0, index - mix.FLIGHT_WINDOW), index + 1):
                assert bases[j] not in bases[max(0, j - mix.FLIGHT_WINDOW):j], (index, j)
            harq4_blocks = sum(receiver.derive(job.desc).ulsch.c for job in run.jobs[max(0, index - mix.FLIGHT_WINDOW):index]
                               if job.desc.harq4 and receiver.derive(job.desc).ulsch is not None)
            assert harq4_blocks <= run.settings.park_blocks
            if preempt.has_blocks(run.jobs[index]):
                assert (run.jobs[index].tid, run.jobs[index].no_preempt) == (1, 0)


def test_regions_are_shared_only_inside_a_tb(runs):
    for run in runs:
        owner = {}
        for job in run.jobs:
            key = process_base(job.desc)
            mine = job.tb_id if job.tb_id >= 0 else id(job.tx)
            assert owner.setdefault(key, mine) == mine


def test_no_error_depends_on_parking(runs):
    for run in runs:
        bad = set(run.settings.bad_desc)

        def may_park(index):
            d = run.jobs[index].desc
            return not (d.urgent or d.part1 or index in bad)

        def settled(index):
            base = process_base(run.jobs[index].desc)
            return not any(may_park(j) for j in range(index) if process_base(run.jobs[j].desc) == base)

        for index, _, _ in run.settings.harq_errors:
            assert settled(index)
        for e in run.settings.axi_errors:
            if e.kind == "harq-read":
                assert settled(e.job)
            if e.kind == "harq-write" and e.resp == receiver.RESP_DECERR:
                assert not may_park(e.job) or run.jobs[e.job].desc.harq4
        assert dict(run.statistics())["axi_err"] == len(run.axi_errors)

import dataclasses

from pudmodel import descriptor, governor, preempt, session


def small_run(**options):
    settings = session.Settings(bg=2, zc=52, snr=10, seed=3, decode=False, **options)
    return session.build(settings)


def test_urgent_is_word_6_bit_25():
    desc = descriptor.Descriptor(tag=1, a=100, bg=1, qm=2, nl=1, rv=0, urgent=True)
    words = descriptor.pack(desc)
    assert words[6] == 1 << 25
    assert descriptor.unpack(words).urgent
    assert not descriptor.unpack(descriptor.pack(dataclasses.replace(desc, urgent=False))).urgent


def test_urgent_changes_no_value():
    plain = small_run(jobs=3, combine_seq=[0], process_seq=[0, 1, 2])
    urgent = small_run(jobs=3, combine_seq=[0], process_seq=[0, 1, 2], urgent_seq=[0, 0, 1])
    for a, b in zip(plain.jobs, urgent.jobs):
        assert a.result.record == b.result.record
        assert [list(x) for x in a.result.engine_inputs] == [list(x) for x in b.result.engine_inputs]
    assert {k: list(v) for k, v in plain.memory_after.items()} == {k: list(v) for k, v in urgent.memory_after.items()}
    assert [job.tid for job in urgent.jobs] == [0, 0, 1]
    assert [job.no_preempt for job in urgent.jobs] == [0, 0, 0]


def test_own_region_in_flight_gives_no_preempt():
    # The first job's beats outlast the URGENT job's calculation by far
    settings = session.Settings(bg=1, zc=384, qm=4, layers=2, rate=0.5, seed=3, decode=False, jobs=2,
                                combine_seq=[0], cbs_seq=[4, 1], process_seq=[0, 0], urgent_seq=[0, 1])
    run = session.build(settings)
    ends = preempt.last_beats(run.streams[16], 2)
    assert ends[0] >= preempt.IN_FLIGHT_BASE + 2 * preempt.IN_FLIGHT_PER_JOB
    assert run.jobs[1].no_preempt == 1 and run.jobs[1].tid == 0
    assert run.jobs[1].result.record[0] >> preempt.COMP0_NO_PREEMPT & 1


def test_short_job_ahead_leaves_no_preempt_free():
    run = small_run(jobs=2, combine_seq=[0], process_seq=[0, 0], urgent_seq=[0, 1])
    assert run.jobs[1].no_preempt == preempt.FREE and run.jobs[1].tid == preempt.FREE
    assert run.jobs[1].served == preempt.FREE
    assert not run.jobs[1].result.record[0] >> preempt.COMP0_NO_PREEMPT & 1


def test_finished_jobs_before_a_staged_post_do_not_count():
    run = small_run(jobs=2, combine_seq=[0], process_seq=[0, 0], urgent_seq=[0, 1], post_after_records=1)
    assert run.jobs[1].no_preempt == 0 and run.jobs[1].tid == 1


def test_shared_base_ahead_is_rule_two():
    # Jobs 0 and 1 share a region, and job 2 is on a region of its own
    settings = session.Settings(bg=1, zc=384, qm=4, layers=2, rate=0.5, seed=3, decode=False, jobs=3,
                                combine_seq=[0, 1, 0], cbs_seq=[4, 4, 1], process_seq=[0, 0, 1],
                                urgent_seq=[0, 0, 1])
    run = session.build(settings)
    assert run.jobs[2].no_preempt == 1


def test_harq4_blocks_ahead_beyond_the_park_ring():
    settings = session.Settings(bg=1, zc=384, qm=4, layers=2, rate=0.5, seed=3, decode=False, jobs=2,
                                combine_seq=[0], cbs_seq=[4, 1], process_seq=[0, 1], urgent_seq=[0, 1],
                                harq4_seq=[1, 0], park_blocks=0)
    assert session.build(settings).jobs[1].no_preempt == 1
    assert session.build(dataclasses.replace(settings, park_blocks=3)).jobs[1].no_preempt == 1
    assert session.build(dataclasses.replace(settings, park_blocks=4)).jobs[1].no_preempt == 0


def test_jobs_without_code_blocks():
    # A UCI-only URGENT job is served as URGENT and never gets NO_PREEMPT, and
    # a UCI-only job ahead takes no part in the rules
    run = small_run(jobs=2, tbs=0, ack=4, csi1=12, prb=4, process_seq=[0, 0], urgent_seq=[1])
    assert [(job.served, job.no_preempt) for job in run.jobs] == [(1, 0), (1, 0)]
    # A rejected URGENT job is served as URGENT, with no TB packet
    run = small_run(jobs=2, combine_seq=[0], process_seq=[0, 1], urgent_seq=[1], bad_desc=[0])
    assert (run.jobs[0].served, run.jobs[0].no_preempt, run.jobs[0].tid) == (1, 0, 0)
    assert (run.jobs[1].served, run.jobs[1].no_preempt, run.jobs[1].tid) == (1, 0, 1)


def test_timing_terms_follow_the_interface_chapter():
    settings = session.Settings(bg=1, zc=384, qm=4, layers=2, rate=0.5, seed=3, decode=False, cbs=2,
                                iter_limit=25)
    job = session.build(settings).jobs[0]
    p = job.result.setup.ulsch
    t_in16, t_in8, t_blk = preempt.timing(job)
    assert t_in16 == sum(max(-(-e // 16), p.nlines) for e in p.e)
    assert t_in8 == sum(max(-(-e // 8), p.nlines) for e in p.e)
    assert t_blk == max(160 + 25 * governor.iteration_timing(1, rows)[0] for rows in p.rows)
    assert governor.iteration_timing(1, 25)[0] == 221


def test_park_ring_clears_every_region():
    run = small_run(jobs=3, combine_seq=[0], process_seq=[0, 5, 15], urgent_seq=[0, 0, 1])
    base = preempt.park_base(run)
    assert base % 512 == 0
    for job in run.jobs:
        top = preempt.process_base(job.desc) + job.result.setup.ulsch.c * 25600
        assert top <= base


def test_staged_posts_in_job_text():
    run = small_run(jobs=3, combine_seq=[0], process_seq=[0, 1, 2], urgent_seq=[0, 1, 1],
                    post_at_beat=[(1, 100), (2, 300)])
    text = run.job_text()
    assert ("post_at_job 1\npost_at_beat16 64\npost_at_beat8 64\n"
            "post_at_job 2\npost_at_beat16 12c\npost_at_beat8 12c\n") in text
    run = small_run(jobs=3, combine_seq=[0], process_seq=[0, 1, 2], urgent_seq=[0, 1, 1],
                    post_at_beat=[(2, "@2")])
    starts = [i for i, beat in enumerate(run.streams[8]) if beat[0] & 2]
    assert f"post_at_beat8 {starts[2]:x}\n" in run.job_text()
    # Staged jobs are never certainly in flight, but none here shares a region
    assert [job.no_preempt for job in run.jobs] == [0, 0, 0]


def test_post_after_a_record():
    run = small_run(jobs=3, combine_seq=[0], process_seq=[0, 1, 1], urgent_seq=[0, 0, 1],
                    post_at_beat=[(1, 10)], post_after_record=[(2, 1)])
    assert "post_at_job 1\npost_at_beat16 a\npost_at_beat8 a\npost_at_job 2\npost_after_record 1\n" in run.job_text()
    # Job 1 shares job 2's region but is done before job 2 is posted
    assert run.jobs[2].no_preempt == 0


def test_urgent_lost_with_its_descriptor_beat():
    # Beat 3 carries word 6, so an error there reads URGENT as 0, while an
    # error on another beat rejects the job with URGENT intact
    run = small_run(jobs=3, combine_seq=[0], process_seq=[0, 1, 2], urgent_seq=[1],
                    axi_errors=[session.AxiError(0, "desc", 3), session.AxiError(1, "desc", 5)])
    assert (run.jobs[0].urgent_seen, run.jobs[0].served) == (False, 0)
    assert (run.jobs[1].urgent_seen, run.jobs[1].served, run.jobs[1].tid) == (True, 1, 0)
    assert (run.jobs[2].served, run.jobs[2].tid, run.jobs[2].no_preempt) == (1, 1, 0)

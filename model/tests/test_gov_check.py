"""The top-level post-check on logs written here from the model, as a
design that follows the specification would give them, and on copies with
one deliberate fault each."""

import importlib.util
import os

import numpy as np
import pytest

from pudmodel import governor, receiver, session, vectors

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


def _gov_check():
    spec = importlib.util.spec_from_file_location("gov_check", os.path.join(ROOT, "dv", "tb", "gov_check.py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def _write_run(folder, run, starts_after=900, tail=150, time_base=0, fault=None, jump=0, grid=20_000,
               middle=5):
    """Vectors and a log in which block r of a job starts `starts_after`
    cycles after the job's first LLR beat, plus the engine time of the
    blocks before it on one engine, with TIME 0 at cycle 1 and `time_base`
    from cycle 40. With `jump`, TIME leaps ahead by that much 300 cycles into
    the second job's first block. Job j opens at cycle 100 + j x `grid`,
    and a governed job's deadline leaves its blocks `middle` iterations."""
    lines = ["reset 1"]
    anchors = [(1, 0)]
    if time_base:
        anchors.append((40, time_base))

    def time_of(cycle):
        base, value = max(a for a in anchors if a[0] <= cycle)
        return (value + cycle - base) & 0xFFFFFFFF

    for index, job in enumerate(run.jobs):
        p = job.result.setup.ulsch
        if job.desc.gov and p is not None:
            t_iter = governor.iteration_timing(p.bg, p.rows[0])[0]
            start = 100 + index * grid + starts_after
            job.desc.deadline = (time_of(start) + governor.T_TAIL
                                 + p.c * (governor.T_LOAD + middle * t_iter)) & 0xFFFFFFFF
    vectors.write_all(str(folder), run)

    cycle = 100
    records = []
    stats = dict(crc_fail=0, iters=0, early_stop=0, late=0, capped=0, dl_stop=0)
    for index, job in enumerate(run.jobs):
        lines.append(f"llr {index} {cycle}")
        res = job.result
        d = job.desc
        record = list(res.record)
        if res.tb_bits is not None:
            p = res.setup.ulsch
            traces = [governor.trace_block(v, p, r, d.iter_limit, d.offset) for r, v in enumerate(res.engine_inputs)]
            start = cycle + starts_after
            if jump and index == 1:
                anchors.append((start + 300, (time_of(start + 300) + jump) & 0xFFFFFFFF))
            outcomes = []
            for r, trace in enumerate(traces):
                if fault == "overlap" and r == 1:
                    start -= governor.T_LOAD + duration - 10
                t = time_of(start)
                t_iter, t_dec = governor.iteration_timing(p.bg, p.rows[r])
                rule = governor.for_block(d, p.c, r, t, t_iter, 1)
                if fault == "early_backstop" and rule.governed:
                    rule.threshold = (rule.threshold - t_iter) & 0xFFFFFFFF
                count, stop = governor.stop_decision(trace, d.es_syn, d.es_crc, rule,
                                                     lambda k: time_of(start + governor.decision_cycles(t_dec, t_iter, k)))
                duration = governor.decision_cycles(t_dec, t_iter, count)
                cap = rule.cap + 1 if fault == "cap" and r == 0 else rule.cap
                if fault == "duration" and r == 0:
                    duration += 1
                stamp = t
                if fault == "stamp" and r == 0:
                    stamp = time_of(cycle - 5)
                outcomes.append(governor.BlockOutcome(trace[count - 1][0], count, stop, cap, t=stamp,
                                                      duration=duration))
                start += governor.T_LOAD + duration
            decoded = [receiver.BlockResult(o.bits, o.iterations, o.stop) for o in outcomes]
            tb_bits, tb_crc_ok, status = receiver.desegment(decoded, p)
            for o in outcomes:
                o.crc_ok = governor.block_crc_ok(o.bits, p, tb_crc_ok)
            end = start + tail
            late = d.gov and governor.after(time_of(end), d.deadline)
            summary = governor.summarize(d, outcomes, late)
            words = summary.words if d.cbs else ()
            beats = vectors.tb_beats(d.tag, tb_bits, status, words)
            for k, (user, last, keep, data) in enumerate(beats):
                c = end - len(beats) + 1 + k
                lines.append(f"tb {c} {time_of(c):08x} {user:05x} {last} {keep:02x} {data:016x}")
            record = receiver.completion_record(d, res.flags, True, status)[:3] + [record[3] & 0xFFFF]
            record[3] = governor.record_word3(record[3], summary)
            stats["crc_fail"] += not status & 1
            stats["iters"] += status >> 40 & 0xFFFF
            stats["early_stop"] += status >> 32 & 0xFF
            stats["dl_stop"] += status >> 56 & 0xFF
            stats["late"] += int(late)
            stats["capped"] += summary.capped
        cycle = 100 + (index + 1) * grid
        records.append(record)
    for record in records:
        lines.append("rec " + " ".join(f"{w:08x}" for w in record))
    for name, value in stats.items():
        lines.append(f"stat {name} {value}")
    lines += [f"time {c} {v:08x}" for c, v in anchors[1:]]
    lines.append(f"end {cycle} reads 1")
    log = os.path.join(str(folder), "governor.log")
    with open(log, "w") as out:
        out.write("\n".join(lines) + "\n")
    return log


@pytest.fixture(scope="module")
def run_mid():
    return session.build(session.Settings(bg=1, zc=384, cbs=2, snr=-1.0, seed=5, iter_limit=10, jobs=3,
                                          combine_seq=[0], gov=True, block_status=True, min_iter=2,
                                          deadline="mid", build="small"))


def test_a_faithful_log_passes(tmp_path, run_mid):
    log = _write_run(tmp_path, run_mid)
    assert _gov_check().main(["--vec", str(tmp_path), "--log", log]) == 0


@pytest.mark.parametrize("fault", ["cap", "duration", "stamp", "early_backstop", "overlap"])
def test_each_fault_fails(tmp_path, run_mid, fault):
    log = _write_run(tmp_path, run_mid, fault=fault, jump=1500)
    assert _gov_check().main(["--vec", str(tmp_path), "--log", log]) == 1


def test_a_time_jump_gives_deadline_stops(tmp_path, run_mid):
    log = _write_run(tmp_path, run_mid, jump=1500)
    check = _gov_check()
    assert check.main(["--vec", str(tmp_path), "--log", log, "--expect-deadline-stops", "1"]) == 0
    assert check.main(["--vec", str(tmp_path), "--log", log, "--expect-deadline-stops", "9"]) == 1


def test_a_wrapped_clock(tmp_path):
    run = session.build(session.Settings(bg=1, zc=384, cbs=2, snr=-1.0, seed=6, iter_limit=12, jobs=2,
                                         combine_seq=[0], gov=True, block_status=True, min_iter=2,
                                         deadline="mid", build="small", time_base=0xFFFFF000))
    log = _write_run(tmp_path, run, starts_after=2500, time_base=0xFFFFF000, jump=2000)
    check = _gov_check()
    assert check.main(["--vec", str(tmp_path), "--log", log, "--expect-middle", "1"]) == 0


def test_a_time_write_backwards_settles_each_stamp(tmp_path, run_mid, capsys):
    log = _write_run(tmp_path, run_mid, jump=-1500)
    check = _gov_check()
    assert check.main(["--vec", str(tmp_path), "--log", log, "--expect-repeated-stamps", "1"]) == 0
    assert "0 left open" in capsys.readouterr().out


def test_a_lost_write_backwards_fails(tmp_path, run_mid):
    log = _write_run(tmp_path, run_mid, jump=-1500)
    lines = [line for line in open(log) if not line.startswith("time ")]
    with open(log, "w") as out:
        out.writelines(lines)
    assert _gov_check().main(["--vec", str(tmp_path), "--log", log, "--expect-repeated-stamps", "1"]) == 1


def test_a_check_that_never_fires_fails(tmp_path, run_mid):
    # Deliberate test bug: the replay gives up on every block, so with the
    # counters left out, as after a quiesce, nothing of the governor is
    # compared
    log = _write_run(tmp_path, run_mid)
    check = _gov_check()
    check.replay_block = lambda *args: None
    assert check.main(["--vec", str(tmp_path), "--log", log, "--no-stats"]) == 1


def test_the_engine_checkers_must_have_counted(tmp_path, run_mid):
    log = _write_run(tmp_path, run_mid)
    sim_log = os.path.join(str(tmp_path), "sim.log")
    check = _gov_check()
    with open(sim_log, "w") as out:
        out.write("engine governor: 6 blocks checked\n")
    assert check.main(["--vec", str(tmp_path), "--log", log, "--sim-log", sim_log]) == 0
    with open(sim_log, "w") as out:
        out.write("engine governor: 0 blocks checked\n")
    assert check.main(["--vec", str(tmp_path), "--log", log, "--sim-log", sim_log]) == 1
    with open(sim_log, "w") as out:
        out.write("PASS\n")
    with pytest.raises(SystemExit):
        check.main(["--vec", str(tmp_path), "--log", log, "--sim-log", sim_log])

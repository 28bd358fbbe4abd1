"""A run of one or more jobs: set-up, transmission, expected outputs."""

from dataclasses import dataclass, field

import numpy as np

from . import channel, governor, harq4, nrcore, plan, preempt, receiver, records, soft, transmitter, vectors
from .descriptor import Descriptor

RING_BASE = 0x0000100000
HARQ_BASE = 0x0100000000
FIRST_TAG = 0x100
DESC_BYTES = 512
DESC_BEAT_BYTES = 8
LINE_BYTES = 32

# Ports of axi_err.txt
PORT_DESC_R = 0
PORT_HARQ_R = 1
PORT_HARQ_B = 2

AXI_ERROR_KINDS = ("desc", "harq-read", "harq-write")
RESPONSES = {"slverr": receiver.RESP_SLVERR, "decerr": receiver.RESP_DECERR}


@dataclass(frozen=True)
class AxiError:
    """An error response on one AXI transfer of one job: a descriptor beat
    (`index` is the beat), a HARQ read line or a HARQ write burst (`index` is
    the line or burst of block `block`)."""
    job: int
    kind: str
    index: int
    block: int = 0
    resp: int = receiver.RESP_SLVERR

    def text(self):
        resp = "DECERR" if self.resp == receiver.RESP_DECERR else "SLVERR"
        if self.kind == "desc":
            return f"job {self.job} descriptor read error {resp} at beat {self.index}"
        what = "line" if self.kind == "harq-read" else "burst"
        return f"job {self.job} HARQ {self.kind[5:]} error {resp} at block {self.block} {what} {self.index}"


@dataclass
class Settings:
    bg: int = 1
    zc: int = 384
    qm: int = 2
    layers: int = 1
    rv: int = 0
    ack: int = 0
    csi1: int = 0
    csi2: int = 0
    snr: float = 20.0
    seed: int = 1
    tbs: int = -1
    cbs: int = 1
    prb: int = 0
    symbols: int = 14
    hops: int = 2
    rate: float = 0.0
    jobs: int = 0
    rv_seq: list = None
    qm_seq: list = None
    combine_seq: list = None
    process_seq: list = None
    harq4: bool = False
    harq4_seq: list = None
    part1: bool = False
    bypass: bool = False
    nref: int = 0
    iter_limit: int = 8
    offset: int = 1
    es_syn: bool = True
    es_crc: bool = True
    rnti: int = 0x4601
    nid: int = 0x155
    llr_scale: float = channel.DEFAULT_LLR_SCALE
    betas: tuple = None
    alpha: float = plan.ALPHA
    bad_desc: list = None
    harq_errors: list = None
    axi_errors: list = None
    frame_errors: list = None
    noiseless: bool = False
    decode: bool = True
    gov: bool = False
    block_status: bool = False
    min_iter: int = 1
    deadline: str = "far"
    build: str = "large"
    time_base: int = 0
    time_write: tuple = None
    load: float = 1.5
    no_gov_jobs: list = None
    soft: bool = False
    soft_seq: list = None
    urgent_seq: list = None
    cbs_seq: list = None
    prb_seq: list = None
    snr_seq: list = None
    park_blocks: int = preempt.PARK_BLOCKS
    post_after_records: int = 0
    post_at_beat: list = None
    post_after_record: list = None


@dataclass
class Job:
    desc: Descriptor
    llrs: np.ndarray
    tx: object
    result: object = None
    tb_bits: object = None
    tb_id: int = 0
    n_prb: int = None
    betas: tuple = None
    deadline_mode: str = "far"
    urgent_seen: bool = False
    served: int = 0
    tid: int = 0
    no_preempt: int = 0


@dataclass
class Session:
    settings: Settings
    jobs: list = field(default_factory=list)
    memory_before: dict = field(default_factory=dict)
    memory_after: dict = field(default_factory=dict)
    decoded: bool = False
    decode_error: str = ""
    beat_counts: dict = field(default_factory=dict)
    streams: dict = field(default_factory=dict)
    dropped: dict = field(default_factory=dict)
    axi_errors: list = field(default_factory=list)
    n_prb: int = 0
    betas: tuple = ()
    notes: list = field(default_factory=list)
    governor: dict = None

    @property
    def read_errors(self):
        """Failing HARQ reads as (line address, count among the reads of that line)."""
        return [(address, count) for port, address, count, _ in self.axi_errors if port == PORT_HARQ_R]

    @property
    def ring_size(self):
        return max(16, len(self.jobs) + 1)

    def job_text(self):
        lines = [
            f"ring_base {RING_BASE:010x}",
            f"ring_size {self.ring_size:x}",
            f"ring_tail {len(self.jobs):x}",
            f"jobs {len(self.jobs):x}",
            f"llr_beats16 {self.beat_counts.get(16, 0):x}",
            f"llr_beats8 {self.beat_counts.get(8, 0):x}",
            f"expect_tb {int(self.decoded):x}",
            f"frame_drops16 {self.dropped.get(16, 0):x}",
            f"frame_drops8 {self.dropped.get(8, 0):x}",
        ]
        if self.settings.time_base:
            lines.append(f"time_set {self.settings.time_base & 0xFFFFFFFF:x}")
        if self.settings.time_write:
            job, value = self.settings.time_write
            lines.append(f"time_write_job {job:x}")
            lines.append(f"time_write_value {value & 0xFFFFFFFF:x}")
        if any(job.deadline_mode == "half" for job in self.jobs):
            lines.append("deadline_at_post 1")
        if preempt.any_urgent(self):
            lines.append(f"park_base {preempt.park_base(self):010x}")
            lines.append(f"park_blocks {self.settings.park_blocks:x}")
        if self.settings.post_after_records:
            lines.append(f"post_after_records {self.settings.post_after_records:x}")
        stages = [(job, "beat", beat) for job, beat in self.settings.post_at_beat or []]
        stages += [(job, "record", record) for job, record in self.settings.post_after_record or []]
        for job, kind, value in sorted(stages):
            lines.append(f"post_at_job {job:x}")
            if kind == "record":
                lines.append(f"post_after_record {value:x}")
                continue
            for lanes in (16, 8):
                lines.append(f"post_at_beat{lanes} {preempt.post_beat(self, value, lanes):x}")
        if not self.decoded:
            lines.append(f"# TB and completion expectations left out: {self.decode_error}")
        for index, job in enumerate(self.jobs):
            d = job.desc
            text = (
                f"# job {index} tag {d.tag:#06x}: A {d.a} BG{d.bg} Qm {d.qm} NL {d.nl} rv {d.rv}"
                f" combine {int(d.combine)} part1 {int(d.part1)} process {d.process}"
                + (" harq4 1" if d.harq4 else "") + (" soft 1" if d.soft else "") +
                (f" urgent 1 served {job.served:x} tid {job.tid:x} no_preempt {job.no_preempt:x}" if d.urgent else "") +
                f" O ack/csi1/csi2 {d.o_ack}/{d.o_csi1}/{d.o_csi2}"
                f" G ack/csi1/csi2/ulsch {d.g_ack}/{d.g_csi1}/{d.g_csi2}/{d.g_ulsch}"
                f" symbols {len(d.symbols)} PRB {self.n_prb if job.n_prb is None else job.n_prb}"
                f" beta {'/'.join(f'{b:g}' for b in (self.betas if job.betas is None else job.betas))}"
            )
            setup = job.result.setup
            if setup.errors:
                text += " rejected"
            if job.result.record[0] >> 16 & (1 << receiver.ERR_FRAME):
                text += " framing_error"
            if job.result.record[0] >> 16 & (1 << receiver.ERR_HARQ_AXI):
                text += " harq_axi_error"
            if job.result.record[0] >> 16 & (1 << receiver.ERR_DESC_AXI):
                text += " descriptor_read_error"
            if setup.ulsch is not None:
                p = setup.ulsch
                text += (
                    f" C {p.c} K' {p.kp} Zc {p.zc} F {p.f} Ncb {p.ncb} k0 {p.k0}"
                    f" E {'/'.join(str(e) for e in sorted(set(p.e)))} rows {'/'.join(str(r) for r in sorted(set(p.rows)))}"
                )
            if job.desc.gov or job.desc.cbs:
                text += (f" gov {int(job.desc.gov)} cbs {int(job.desc.cbs)} min_iter {job.desc.min_iter}"
                         f" deadline {job.desc.deadline:#010x} ({job.deadline_mode})")
            if job.result.tb_bits is not None:
                sent_ok = np.array_equal(job.result.tb_bits, job.tb_bits)
                text += f" crc_ok {job.result.status & 1} matches_sent {int(sent_ok)}"
            lines.append(text)
        lines.extend(f"# {note}" for note in self.notes)
        return "\n".join(lines) + "\n"


    def statistics(self):
        """Expected statistics counters after the run, from a cleared start."""
        records = [job.result.record[0] for job in self.jobs]
        flags = [word >> 16 & 0xFF for word in records]
        blocks = [block for job in self.jobs for block in job.result.decoded]
        governed = [job.result.gov for job in self.jobs if getattr(job.result, "gov", None) is not None]
        frame_jobs = sum(1 for f in flags if f & 1 << receiver.ERR_FRAME)
        # STAT_SOFT is listed only in runs with SOFT, so other runs keep
        # their vectors, and the testbench expects 0 without the line
        extra = [("soft", soft.count(self))] if any(job.desc.soft for job in self.jobs) else []
        return [
            ("jobs", len(self.jobs)),
            ("blocks", len(blocks)),
            ("crc_fail", sum(1 for word in records if word >> 25 & 1 and not word >> 24 & 1)),
            ("iters", sum(block.iterations for block in blocks)),
            ("early_stop", sum(1 for block in blocks if block.stop in governor.EARLY_REASONS)),
            ("frame_err16", frame_jobs + self.dropped.get(16, 0)),
            ("frame_err8", frame_jobs + self.dropped.get(8, 0)),
            ("desc_err", sum(1 for f in flags if f & 1 << receiver.ERR_DESC)),
            ("axi_err", len(self.axi_errors)),
            ("stray", 0),
            ("late", sum(1 for g in governed if g.summary.late)),
            ("capped", sum(g.summary.capped for g in governed)),
            ("dl_stop", sum(1 for block in blocks if block.stop == governor.STOP_DEADLINE)),
        ] + extra


class FramingMismatch(ValueError):
    pass


def _sequence(values, default, count):
    if not values:
        return [default] * count
    return [values[i % len(values)] for i in range(count)]


def build(settings):
    s = settings
    rng = np.random.default_rng(s.seed)
    count = s.jobs or max(len(s.rv_seq or []), len(s.qm_seq or []), len(s.combine_seq or []), 1)
    rvs = _sequence(s.rv_seq, s.rv, count)
    qms = _sequence(s.qm_seq, s.qm, count)
    combines = s.combine_seq or ([0] + [1] * (count - 1))
    combines = _sequence(combines, 0, count)
    processes = _sequence(s.process_seq, 0, count)
    narrow = _sequence(s.harq4_seq, int(s.harq4), count)
    softs = _sequence(s.soft_seq, int(s.soft), count)

    blocks_list = _sequence(s.cbs_seq, s.cbs, count)
    prb_list = _sequence(s.prb_seq, s.prb, count)
    snr_list = _sequence(s.snr_seq, s.snr, count)
    urgent_list = _sequence(s.urgent_seq, 0, count)
    o = (s.ack, s.csi1, s.csi2)
    rate = s.rate or transmitter.DEFAULT_RATE[qms[0]]

    # TB size and allocation of each code block count, all at the first
    # transmission's modulation order
    sizes = {}

    def sizing(blocks, prb):
        if (blocks, prb) not in sizes:
            # 0 blocks makes a UCI-only job
            a = 0 if blocks == 0 else s.tbs if s.tbs >= 0 else transmitter.choose_tb_size(s.bg, s.zc, blocks)
            betas = tuple(s.betas) if s.betas is not None else plan.BETAS
            if prb:
                n_prb = prb
            else:
                n_prb, betas = transmitter.choose_allocation(o, a, s.bg, qms[0], s.layers, s.symbols, s.hops,
                                                             rate, s.betas, s.alpha)
            sum_k = 0
            c = 1
            if a:
                p = nrcore.segment(a, s.bg)
                sum_k = p.c * p.k
                c = p.c
            sizes[blocks, prb] = (a, n_prb, betas, sum_k, c)
        return sizes[blocks, prb]

    job_sizes = [sizing(blocks_list[i], prb_list[i]) for i in range(count)]
    _, n_prb, betas, _, _ = job_sizes[0]
    c_max = max(size[4] for size in job_sizes)
    session = Session(settings=s, n_prb=n_prb, betas=betas)
    stride = c_max * nrcore.HARQ_CB_STRIDE
    # A run in 4-bit storage alone uses the halved stride that the format allows
    if all(narrow):
        stride = c_max * harq4.CB_STRIDE

    tb_bits = None
    tb_id = -1
    tag = FIRST_TAG
    for index in range(count):
        a, job_prb, job_betas, sum_k, _ = job_sizes[index]
        if not combines[index] or tb_bits is None or len(tb_bits) != a:
            tb_bits = rng.integers(0, 2, a).astype(np.uint8)
            tb_id += 1
        payload = {name: rng.integers(0, 2, bits).astype(np.uint8) for name, bits in zip(("ack", "csi1", "csi2"), o)}
        job_plan = plan.build_plan(o, job_prb, s.symbols, s.hops, s.layers, qms[index], sum_k, job_betas, s.alpha)
        desc = Descriptor(
            tag=tag, a=a, bg=s.bg, qm=qms[index], nl=s.layers, rv=rvs[index],
            bypass=s.bypass, combine=bool(combines[index]), es_syn=s.es_syn, es_crc=s.es_crc,
            harq4=bool(narrow[index]), soft=bool(softs[index]), urgent=bool(urgent_list[index]),
            gov=s.gov and index not in (s.no_gov_jobs or []), cbs=s.block_status,
            min_iter=s.min_iter if s.gov else 0, iter_limit=s.iter_limit, offset=s.offset, process=processes[index],
            harq_base=HARQ_BASE, proc_stride=stride, nref=s.nref, rnti=s.rnti, nid=s.nid,
            o_ack=s.ack, g_ack=job_plan.g["ack"], o_csi1=s.csi1, g_csi1=job_plan.g["csi1"],
            o_csi2=s.csi2, g_csi2=job_plan.g["csi2"], g_ulsch=job_plan.g["ulsch"],
            symbols=transmitter.descriptor_symbols(job_plan),
        )
        tx = transmitter.transmit(desc, job_plan, tb_bits, payload, snr_list[index], rng, s.llr_scale, s.noiseless)
        passes = []
        if s.part1:
            first = Descriptor(**{**desc.__dict__, "symbols": list(desc.symbols)})
            first.part1 = True
            first.tag = tag
            tag += 1
            passes.append(first)
        desc.tag = tag
        tag += 1
        passes.append(desc)
        for job_desc in passes:
            session.jobs.append(Job(desc=job_desc, llrs=tx.llrs, tx=tx, tb_bits=tb_bits, tb_id=tb_id,
                                    deadline_mode=s.deadline,
                                    n_prb=None if job_prb == n_prb else job_prb,
                                    betas=None if job_betas == betas else job_betas))

    for job_index in s.bad_desc or []:
        session.jobs[job_index].desc.magic = 0x5A
    session.notes = [e.text() for e in s.axi_errors or []]
    return finish(session, rng)


def _check_axi_errors(errors, jobs, setups):
    for e in errors:
        if not 0 <= e.job < len(jobs):
            raise ValueError(f"AXI error on job {e.job}, but the run has {len(jobs)} jobs")
        if e.kind not in AXI_ERROR_KINDS or e.resp not in RESPONSES.values():
            raise ValueError(f"unknown AXI error {e}")
        if e.kind == "desc":
            if not 0 <= e.index < DESC_BYTES // DESC_BEAT_BYTES:
                raise ValueError(f"job {e.job}: a descriptor read error needs a beat of 0 to 63")
            continue
        p = setups[e.job].ulsch
        if p is None:
            raise ValueError(f"job {e.job} is rejected or has no UL-SCH, so it makes no HARQ access")
        if e.kind == "harq-read" and not jobs[e.job].desc.combine:
            raise ValueError(f"job {e.job} does not combine, so it reads no HARQ line")
        lines = receiver.memory_lines(jobs[e.job].desc, p)
        count = lines if e.kind == "harq-read" else -(-lines // receiver.HARQ_BURST_LINES)
        if not (0 <= e.block < p.c and 0 <= e.index < count):
            raise ValueError(f"job {e.job} has no {e.kind[5:]} {e.index} in block {e.block}")


def finish(session, rng):
    """HARQ memory, LLR streams and every expected output of the jobs of a
    session, which must already hold their descriptors and LLRs."""
    s = session.settings
    memory = {}
    session.axi_errors = []
    errors = [AxiError(job, "harq-read", line, block) for job, block, line in s.harq_errors or []]
    errors += list(s.axi_errors or [])
    fetch_errors = {e.job for e in errors if e.kind == "desc"}
    setups = []
    for index, job in enumerate(session.jobs):
        setup = receiver.derive(job.desc)
        if setup.errors and index not in (s.bad_desc or []):
            raise ValueError(f"job {index} would be rejected by the front end (for example a polar "
                             "segment above 8192 LLRs); change the UCI sizes or --beta")
        setups.append(receiver.fetch_failed(job.desc) if index in fetch_errors else setup)
    _check_axi_errors(errors, session.jobs, setups)

    # HARQ memory before the run: old contents of every region a job touches
    for job, setup in zip(session.jobs, setups):
        if setup.ulsch is None:
            continue
        for r in range(setup.ulsch.c):
            base = receiver.block_address(job.desc, r)
            if job.desc.harq4:
                count = receiver.memory_lines(job.desc, setup.ulsch)
                for line, lanes in enumerate(harq4.random_region(rng, setup.ulsch, count)):
                    memory.setdefault(base + 32 * line, lanes)
                continue
            for line in range(setup.ulsch.nlines):
                address = base + 32 * line
                if address not in memory:
                    memory[address] = rng.integers(-128, 128, 32)
                    # The pad values of a last line are 0, as the block writes them
                    pad = 32 * (line + 1) - setup.ulsch.nf_len
                    if pad > 0:
                        memory[address][32 - pad:] = 0
    session.memory_before = {k: v.copy() for k, v in memory.items()}

    # LLR streams of both builds and what the ingest makes of them
    damage = {}
    for job_index, kind, symbol in s.frame_errors or []:
        damage.setdefault(job_index, []).append((kind, symbol))
    descs = [job.desc for job in session.jobs]
    seen = None
    for lanes in vectors.LLR_BUILDS:
        stream = []
        for job_index, job in enumerate(session.jobs):
            beats = vectors.llr_beats(job.desc, job.llrs, lanes)
            for kind, symbol in damage.get(job_index, []):
                beats = vectors.frame_error(beats, kind, symbol)
            stream.extend(beats)
        session.streams[lanes] = stream
        taken, session.dropped[lanes] = receiver.ingest(stream, descs, setups, lanes)
        view = [None if t is None else (t.llrs.tolist(), t.frame_error, t.complete) for t in taken]
        if seen is not None and view != seen:
            raise FramingMismatch("the framing errors give different jobs in the two builds")
        seen = view
    ingested = taken

    def job_input(index):
        taken = ingested[index]
        if taken is None:
            return session.jobs[index].llrs, False
        if not taken.complete:
            raise ValueError(f"the stream ends inside job {index}")
        return taken.llrs, taken.frame_error

    # Every failing transfer is named by its address and by its count among
    # the run's transfers to that address (1 for the first): lines for HARQ
    # reads, bursts for HARQ writes, beats for descriptor reads, which the
    # ring makes once each.
    for e in errors:
        if e.kind == "desc":
            address = RING_BASE + DESC_BYTES * e.job + DESC_BEAT_BYTES * e.index
            entry = (PORT_DESC_R, address, 1, e.resp)
            if entry[:2] not in [x[:2] for x in session.axi_errors]:
                session.axi_errors.append(entry)
    failing = {}
    write_failing = {}
    for e in errors:
        base = receiver.block_address(session.jobs[e.job].desc, e.block)
        if e.kind == "harq-read":
            failing.setdefault(e.job, {})[base + LINE_BYTES * e.index] = e.resp
        elif e.kind == "harq-write":
            address = base + LINE_BYTES * receiver.HARQ_BURST_LINES * e.index
            write_failing.setdefault(e.job, {})[address] = e.resp
    reads = {}
    for job_index, job in enumerate(session.jobs):
        setup = setups[job_index]
        if setup.errors or setup.ulsch is None or not job.desc.combine:
            continue
        for block in range(setup.ulsch.c):
            base = receiver.block_address(job.desc, block)
            for line in range(receiver.memory_lines(job.desc, setup.ulsch)):
                address = base + 32 * line
                reads[address] = reads.get(address, 0) + 1
                if address in failing.get(job_index, {}):
                    resp = failing[job_index][address]
                    session.axi_errors.append((PORT_HARQ_R, address, reads[address], resp))

    # The HARQ memory never depends on the decoder, so the engine runs last
    writes = {}
    for index, job in enumerate(session.jobs):
        llrs, framing = job_input(index)
        job_writes = write_failing.get(index, {})
        job.result = receiver.run_job(job.desc, llrs, memory, decode=False, frame_error=framing,
                                      read_errors=set(failing.get(index, {})), write_errors=job_writes,
                                      fetch_error=index in fetch_errors)
        for address in job.result.writes:
            writes[address] = writes.get(address, 0) + 1
            if address in job_writes:
                session.axi_errors.append((PORT_HARQ_B, address, writes[address], job_writes[address]))
    decode = s.decode
    if not decode:
        session.decode_error = "not requested"
    else:
        try:
            for job in session.jobs:
                receiver.decode_job(job.result)
        except Exception as exc:
            decode = False
            session.decode_error = f"engine model failed ({type(exc).__name__}: {exc})"
    session.decoded = decode
    session.memory_after = memory
    if decode and any(job.desc.gov or job.desc.cbs for job in session.jobs):
        traces = governor.apply(session, [job.deadline_mode for job in session.jobs], s.build,
                                s.time_base, s.time_write, s.load)
        session.governor = {"build": s.build, "time_base": s.time_base, "time_write": s.time_write,
                            "traces": traces}
    if decode:
        soft.apply(session)

    # Records as software reads them
    first_beat_lost = {e.job for e in errors if e.kind == "desc" and e.index == 0}
    for index, job in enumerate(session.jobs):
        job.result.record = records.completion_words(job.result.record, index % session.ring_size,
                                                     index in first_beat_lost)
    preempt.apply(session)
    preempt.set_record(session)
    return session

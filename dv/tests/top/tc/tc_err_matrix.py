"""AXI error responses on every read and write requester, and queue aborts of every job kind
at every phase: each job's record and bytes checked against the reference model."""

import random

import pyuvm

import gen_inf_cases
from ampmodel import perf
from ampmodel.context import CTX_BYTES, CTX_HIST_END, StreamState
from ampmodel.gather import gather_desc_fields, pack_gather_list, unpack_gather_list
from ampmodel.records import (FLAG_GATHER, FLAG_IRQ, GATHER_ENTRY_BYTES, ErrCode, Format,
                              stateful_flags)
from ampmodel.segment import split_segments, staging_slots
from amp_base_test import AmpBaseTest
from amp_job import AmpJob
from amp_mem_alloc import AmpMemAlloc
from amp_mem_error import RESP_DECERR, RESP_SLVERR

RESPS = {"SLVERR": RESP_SLVERR, "DECERR": RESP_DECERR}
RD_CODE = {RESP_SLVERR: ErrCode.RD_SLVERR, RESP_DECERR: ErrCode.RD_DECERR}
WR_CODE = {RESP_SLVERR: ErrCode.WR_SLVERR, RESP_DECERR: ErrCode.WR_DECERR}
TRACE_LOG2 = 4
# The move cases: job size and output hold a lane (doc/units/segment_scheduler.rst, "Output
# hold"), by configuration name. Server: 320 KiB splits 155,648 + 172,032 (prime 1K).
SPILL_BYTES = {"server": 327680, "bringup": 65537}
SPILL_HOLD_BYTES = {"server": 4096 * 32, "bringup": 1024 * 16}


@pyuvm.test()
class TcErrMatrix(AmpBaseTest):
    """``mode`` "axi": one job on queue A takes one RRESP or BRESP error (``resp`` SLVERR or
    DECERR) on the ``beat`` ("first", "middle", "last") of one burst of the requester
    ``where``, beside a decompress job of queue B (host memory: reads after 20 to 200 cycles,
    out of order, write responses after 2 to 40):

    * ``cmp_src``: a compress job's source read; ``cmp_reread``: the encoder's second read of
      an incompressible source under ``huff = auto`` (the first read of the burst passes);
      ``dst``: a compress job's destination write, ``inf_dst`` a decompress job's: the job
      ends with RD_* or WR_*, its counts and checksum under the model's rules (AmpPartial);
    * ``ctx_restore``: a middle job's read of its context record (RD_*), ``ctx_save``: a first
      job's write of its record (WR_*); the stream is then closed: the next job of the stream
      completes with CTX_INVALID;
    * ``gather_list``: a decompress job's read of its gather list (RD_*);
    * ``move``: the read of a staged segment by the move of a two-segment compress job whose
      second segment outgrows its output hold (``spill_job``) (RD_*);
    * ``msi``: the queue's MSI write: the job's record stands, and the queue goes on with its
      MSI; ``trace``: the job trace ring's first record: jobs complete, the ring's head counts
      every record and the failed slot is not written again;
    * ``desc``: the descriptor fetch: the queue faults, and once the fault is cleared the
      descriptor is fetched again and completes; ``cmpl``: the completion record's write: the
      queue faults with no MSI and goes on once the fault is cleared.

    ``mode`` "abort": QCTRL.ABORT of queue A while a job of ``kind`` (compress on one lane,
    multi: two segments on two lanes, decompress, stateful: a middle job, gather: a
    decompress job with a gather list) stands at ``phase``: "queued" (fetched, not
    dispatched: jobs of queue B hold every engine it needs), "reads" (its source reads in
    flight), "writes" (its destination writes waiting for their responses), "move" (multi,
    the job of ``spill_job``: a move's reads in flight). The job completes with ABORTED
    (AmpPartial: nothing past the model's output, the checksum of what it produced; an
    aborted stateful job writes no context record; a job aborted before dispatch reads and
    writes nothing), QSTATUS.ABORTED is set, and after it is cleared a job on queue A
    completes normally. "unfetched": fetch
    and dispatch held off by CTRL.ENABLE 0, so the abort skips the descriptor, which gets no
    record (doc/units/queue_manager.rst, "Enable, drain and abort").

    In every case a valid job follows on queue A and must complete normally, and the error
    must have been taken exactly once."""

    max_cycles = 2_000_000

    async def body(self):
        self.rng = random.Random(self.params.seed)
        env = self.env
        self.host = env.host
        self.regs = env.regs
        self.text = gen_inf_cases.case("text100000.txt")
        self.block = self.host.read_if.byte_lanes * env.cfg.axi_max_burst_beats
        mode = self.params.get("mode", "axi")
        self.qa, self.qb = self.queues(2)
        if mode == "axi":
            await self.run_axi()
        else:
            await self.run_abort()

    # -- helpers ---------------------------------------------------------------------------

    def data(self, size: int, random_bytes: bool = False) -> bytes:
        if random_bytes:
            return bytes(self.rng.randrange(256) for _ in range(size))
        start = self.rng.randrange(0, len(self.text) - size)
        return self.text[start:start + size]

    def dec_job(self, name, queue, size=3000, level=6, strategy="fixed", fmt="zlib", **kw):
        data = self.data(size)
        return AmpJob(name, op="decompress", queue=queue, fmt=fmt,
                      src=gen_inf_cases.zlib_stream(data, level, strategy, fmt),
                      dst_offset=self.rng.randrange(64), **kw)

    def cmp_job(self, name, queue, src, **kw):
        kw.setdefault("fmt", "gzip")
        return AmpJob(name, op="compress", queue=queue, src=src, src_offset=kw.pop(
            "src_offset", self.rng.randrange(64)), dst_offset=self.rng.randrange(64), **kw)

    def place_src(self, data: bytes) -> int:
        addr = self.env.alloc.alloc("src", len(data), 64, self.rng.randrange(64))
        self.host.write(addr, data)
        return addr

    def block_at(self, addr: int) -> int:
        return addr // self.block * self.block

    def stream_jobs(self, queue, size=6000, level=6, strategy="default", fmt="zlib", cuts=3):
        """The jobs of one stateful stream of ``cuts`` parts and their context record."""
        data = self.data(size)
        stream = gen_inf_cases.zlib_stream(data, level, strategy, fmt)
        bounds = [0] + [len(stream) * (i + 1) // cuts for i in range(cuts - 1)] + [len(stream)]
        ctx = self.env.alloc.alloc("ctx", CTX_BYTES, 64)
        state = StreamState(Format.ZLIB if fmt == "zlib" else Format.RAW
                            if fmt == "raw" else Format.GZIP, queue)
        jobs = []
        for i, (a, b) in enumerate(zip(bounds, bounds[1:])):
            pos = "first" if i == 0 else "last" if i == cuts - 1 else "middle"
            job = AmpJob(f"stream_{i}", op="decompress", queue=queue, fmt=fmt,
                         src=stream[a:b], flags=stateful_flags(pos) | FLAG_IRQ, ctx_addr=ctx,
                         dst_cap=len(data) + 64, dst_offset=self.rng.randrange(64))
            job.stream = state
            jobs.append(job)
        return jobs, ctx

    def make_gather(self, name, queue, size=8000, pieces=40):
        """A decompress job whose gzip stream lies in ``pieces`` elements of a gather list;
        returns the job and the list's address."""
        data = self.data(size)
        stream = gen_inf_cases.zlib_stream(data, 6, "fixed", "gzip")
        cuts = sorted(self.rng.sample(range(1, len(stream)), pieces - 1))
        bounds = [0] + cuts + [len(stream)]
        entries = [(self.place_src(stream[a:b]), b - a) for a, b in zip(bounds, bounds[1:])]
        list_addr = self.env.alloc.alloc("src", 16 * len(entries), 64, self.rng.randrange(64))
        self.host.write(list_addr, pack_gather_list(entries))
        fields = gather_desc_fields(list_addr, entries, FLAG_IRQ, len(stream))
        job = AmpJob(name, op="decompress", queue=queue, fmt="gzip", src=stream,
                     dst_offset=self.rng.randrange(64), **fields)
        return job, list_addr

    # -- AXI error matrix ------------------------------------------------------------------

    async def run_axi(self):
        env = self.env
        host = self.host
        where = self.params.get("where", "cmp_src")
        resp = RESPS[self.params.get("resp", "SLVERR")]
        beat = self.params.get("beat", "first")
        host.set_read_latency(20, 200)
        host.set_read_reorder(True)
        host.set_write_latency(2, 40)
        qa, qb = self.qa, self.qb
        await self.setup([qa, qb], ring_log2=4)
        self.err_args = {"position": beat, "count": 1}
        self.resp = resp
        victims, follow = await getattr(self, f"axi_{where}")(resp)
        bg = [self.dec_job("bg", qb, 4000, 0, "default", "raw")]
        self.follow = follow
        if where not in ("desc", "cmpl", "trace"):
            await self.post(victims + bg, together=True)
            await env.wait_jobs(victims + bg, max_cycles=1_000_000)
        err = self.err
        if where == "msi":
            await self.env.clocks.cycles(500)
            status = await self.regs.read("QSTATUS", qa)
            if self.regs.map.field("QSTATUS", "FAULT", status):
                raise AssertionError(f"QSTATUS {status:#x} of queue {qa}: FAULT set after an MSI "
                                     f"write error; the queue stops")
        if err.hits != 1:
            raise AssertionError(f"the {where} error ({beat} beat) was taken {err.hits} times, "
                                 f"not once (range 0x{err.lo:x}..0x{err.hi:x})")
        if follow:
            await self.post(follow)
            await env.wait_jobs(follow, max_cycles=1_000_000)
        self.logger.info(f"{where} {self.params.get('resp')} on the {beat} beat at cycle "
                         f"{err.cycles[0]}, ID {err.ids[0]}: taken once, the queue went on")

    def partial(self, job, code):
        job.check = "partial"
        job.expect_err = code

    async def axi_cmp_src(self, resp):
        job = self.cmp_job("victim", self.qa, self.data(6000), huff="fixed")
        job.desc["src_addr"] = self.place_src(job.src)
        lo = self.block_at(job.desc["src_addr"] + 2048)
        self.err = self.host.add_error(lo, lo + self.block, resp, "read", **self.err_args)
        self.partial(job, RD_CODE[resp])
        return [job], [self.cmp_job("follow", self.qa, self.data(2000), huff="fixed")]

    async def axi_cmp_reread(self, resp):
        job = self.cmp_job("victim", self.qa, self.data(4000, True), huff="auto", fmt="zlib")
        job.desc["src_addr"] = self.place_src(job.src)
        lo = self.block_at(job.desc["src_addr"] + 1024)
        self.err = self.host.add_error(lo, lo + self.block, resp, "read", skip=1,
                                       **self.err_args)
        self.partial(job, RD_CODE[resp])
        return [job], [self.cmp_job("follow", self.qa, self.data(2000), huff="auto")]

    def dst_error(self, job, cap: int, at: int, resp):
        """Give ``job`` a destination of ``cap`` bytes whose burst at byte ``at`` answers
        ``resp``; the job ends with WR_* under the model's rules."""
        dst = self.env.alloc.alloc("dst", cap, 64, self.rng.randrange(64))
        job.desc["dst_addr"] = dst
        job.dst_cap = cap
        lo = self.block_at(dst + at)
        self.err = self.host.add_error(lo, lo + self.block, resp, "write", **self.err_args)
        self.partial(job, WR_CODE[resp])

    async def axi_dst(self, resp):
        src = self.data(6000)
        job = self.cmp_job("victim", self.qa, src, huff="fixed", fmt="zlib")
        self.dst_error(job, len(src) + 4096, 768, resp)
        return [job], [self.cmp_job("follow", self.qa, self.data(2000), huff="dynamic")]

    async def axi_inf_dst(self, resp):
        src = self.data(6000)
        job = AmpJob("victim", op="decompress", queue=self.qa, fmt="gzip",
                     src=gen_inf_cases.zlib_stream(src, 0, "default", "gzip"))
        self.dst_error(job, len(src) + 256, 2000, resp)
        return [job], [self.dec_job("follow", self.qa)]

    async def axi_ctx_restore(self, resp):
        jobs, ctx = self.stream_jobs(self.qa)
        await self.post(jobs[:1])
        await self.env.wait_jobs(jobs[:1])
        lo = ctx + 0x4000
        self.err = self.host.add_error(lo, lo + self.block, resp, "read", **self.err_args)
        self.partial(jobs[1], RD_CODE[resp])
        # jobs[2] (the last) finds the record closed: CTX_INVALID from the model's state.
        return jobs[1:2], jobs[2:] + [self.dec_job("follow", self.qa)]

    async def axi_ctx_save(self, resp):
        jobs, ctx = self.stream_jobs(self.qa)
        hi = ctx + CTX_HIST_END
        self.err = self.host.add_error(self.block_at(hi - 1), hi, resp, "write",
                                       **self.err_args)
        self.partial(jobs[0], WR_CODE[resp])
        return jobs[:1], jobs[1:2] + [self.dec_job("follow", self.qa)]

    async def axi_gather_list(self, resp):
        job, list_addr = self.make_gather("victim", self.qa)
        lo = self.block_at(list_addr + 256)
        self.err = self.host.add_error(lo, lo + self.block, resp, "read", **self.err_args)
        self.partial(job, RD_CODE[resp])
        return [job], [self.dec_job("follow", self.qa)]

    def spill_job(self, name):
        """A two-segment fixed-code job (prime 1K, raw) whose second segment outgrows its
        lane's output hold (doc/units/segment_scheduler.rst, "Output hold": 128 KiB a lane in
        the server configuration, 16 KiB in bring-up) before the first segment ends: text in
        segment 0, random bytes in segment 1 (fixed codes: more output than input), sized so
        that segment 1 has produced more than its hold by the time segment 0's search ends
        (both lanes search W bytes a cycle). Segment 1 therefore spills into its staging slot
        and is moved; the job's cap is the source size plus an eighth plus 4 KiB."""
        cfg = self.env.cfg
        size = SPILL_BYTES[cfg.name]
        segs = split_segments(size, 2, 1024, cfg)
        if len(segs) != 2:
            raise AssertionError(f"the move case needs a job of two segments, not {len(segs)}")
        head = (self.text * (segs[0].size // len(self.text) + 1))[:segs[0].size]
        src = head + self.rng.randbytes(segs[1].size)
        # Fixed codes of random bytes take 8 or 9 bits a byte: at least the bytes themselves.
        if segs[0].size <= SPILL_HOLD_BYTES[cfg.name]:
            raise AssertionError(f"segment 1 reaches {segs[0].size} bytes of output when "
                                 f"segment 0 ends, not past the {SPILL_HOLD_BYTES[cfg.name]}-byte "
                                 f"hold")
        job = self.cmp_job(name, self.qa, src, huff="fixed", lanes=2, prime=1024, fmt="raw")
        cap = len(src) + len(src) // 8 + 4096
        dst = self.env.alloc.alloc("dst", cap, 64)
        job.desc["dst_addr"] = dst
        job.dst_cap = cap
        return job, segs

    async def axi_move(self, resp):
        job, segs = self.spill_job("victim")
        dst = job.desc["dst_addr"]
        slot = staging_slots(len(job.src), job.dst_cap, segs)[1][0]
        lo = self.block_at(dst + slot + self.block)
        self.err = self.host.add_error(lo, lo + self.block, resp, "read", **self.err_args)
        self.partial(job, RD_CODE[resp])
        return [job], [self.cmp_job("follow", self.qa, self.data(2000), huff="fixed")]

    async def axi_msi(self, resp):
        state = self.env.driver.queues[self.qa]
        self.err = self.host.add_error(state.msi_addr, state.msi_addr + 4, resp, "write",
                                       **self.err_args)
        return [self.dec_job("victim", self.qa)], [self.dec_job("follow", self.qa)]

    async def axi_trace(self, resp):
        env = self.env
        regs = self.regs
        entries = 1 << TRACE_LOG2
        base = env.alloc.alloc("trace", perf.TRACE_RECORD_BYTES * entries, align=64)
        self.host.write(base, bytes(perf.TRACE_RECORD_BYTES * entries))
        await regs.write("TRACE_RING_BASE_LO", base & 0xFFFFFFC0)
        await regs.write("TRACE_RING_BASE_HI", base >> 32)
        await regs.write("TRACE_RING_SIZE", TRACE_LOG2)
        await regs.write("TRACE_CTRL", regs.map.pack("TRACE_CTRL", RING_EN=1))
        self.err = self.host.add_error(base, base + perf.TRACE_RECORD_BYTES, self.resp,
                                       "write", **self.err_args)
        slot0 = []
        self.host.write_listeners.append(
            lambda t: slot0.append(t) if AmpMemAlloc.region_of(t.addr) == "trace"
            and t.byte_span() and t.byte_span()[0] == base else None)
        jobs = [self.dec_job(f"victim_{i}", self.qa) for i in range(3)]
        await self.post(jobs, together=True)
        await env.wait_jobs(jobs, max_cycles=1_000_000)
        await env.clocks.cycles(200)
        head = await regs.read("TRACE_RING_HEAD")
        idx = regs.map.field("TRACE_RING_HEAD", "IDX", head)
        if idx != len(jobs):
            raise AssertionError(f"TRACE_RING_HEAD.IDX {idx} after {len(jobs)} completions")
        if len(slot0) != 1:
            raise AssertionError(f"the failed ring slot was written {len(slot0)} times (a "
                                 f"ring write that fails is not retried)")
        for k in range(1, len(jobs)):
            raw = bytes(self.host.read(base + perf.TRACE_RECORD_BYTES * k,
                                       perf.TRACE_RECORD_BYTES))
            if int.from_bytes(raw[4:8], "little") != jobs[k].final_desc["job_id"]:
                raise AssertionError(f"trace slot {k} does not hold the record of job {k}")
        await regs.write("TRACE_CTRL", 0)
        return jobs, [self.dec_job("follow", self.qa)]

    async def axi_desc(self, resp):
        state = self.env.driver.queues[self.qa]
        slot = state.ring_base + 64 * (state.tail % state.ring_entries)
        self.err = self.host.add_error(slot, slot + 64, resp, "read", **self.err_args)
        victim = self.dec_job("victim", self.qa)
        await self.post([victim, self.dec_job("bg", self.qb)], together=True)
        await self.wait_qstatus(self.qa, "FAULT", "the descriptor-fetch error")
        if victim.expect.observed is not None:
            raise AssertionError("a record was written for a descriptor whose fetch failed")
        irq = await self.regs.read("IRQ_STATUS")
        if not self.regs.map.field("IRQ_STATUS", "DESC_FAULT", irq):
            raise AssertionError(f"IRQ_STATUS {irq:#x}: DESC_FAULT not set")
        await self.regs.write("QSTATUS", self.regs.map.pack("QSTATUS", FAULT=1), self.qa)
        await self.env.wait_jobs([victim], max_cycles=1_000_000)
        return [victim], [self.dec_job("follow", self.qa)]

    async def axi_cmpl(self, resp):
        victim = self.dec_job("victim", self.qa)
        cmpl = self.env.alloc.alloc("cmpl", 32, 32)
        victim.desc["cmpl_addr"] = cmpl
        self.err = self.host.add_error(cmpl, cmpl + 32, resp, "write", **self.err_args)
        await self.post([victim, self.dec_job("bg", self.qb)], together=True)
        await self.wait_qstatus(self.qa, "FAULT", "the record-write error")
        exp = victim.expect
        if exp.record_txn is None or not exp.record_txn.bresp:
            raise AssertionError("queue fault without the failed record write")
        if exp.msi_txn is not None:
            raise AssertionError("an MSI followed a failed record write")
        done = await self.regs.read("QDONE_COUNT", self.qa)
        if done != 0:
            raise AssertionError(f"QDONE_COUNT {done} counts the failed record")
        self.env.cmpl_sb.drop(exp)
        await self.regs.write("QSTATUS", self.regs.map.pack("QSTATUS", FAULT=1), self.qa)
        return [victim], [self.dec_job("follow", self.qa)]

    # -- abort matrix ----------------------------------------------------------------------

    async def run_abort(self):
        env = self.env
        host = self.host
        kind = self.params.get("kind", "decompress")
        phase = self.params.get("phase", "reads")
        qa, qb = self.qa, self.qb
        host.set_read_latency(300 if phase != "writes" else 40)
        host.set_write_latency(400 if phase == "writes" else 2, 400 if phase == "writes" else 30)
        await self.setup([qa, qb], ring_log2=4)
        victim = await self.abort_victim(kind, phase)
        self.partial(victim, ErrCode.ABORTED)
        ctx_before = None
        if kind == "stateful":
            ctx = victim.desc["ctx_addr"]
            ctx_before = bytes(host.read(ctx, CTX_BYTES))
        bg = self.blockers(kind) if phase == "queued" else [self.dec_job("bg", qb, 3000)]
        if phase == "unfetched":
            await self.regs.write("CTRL", 0)
        await self.post(bg, together=True)
        if phase == "queued":  # every engine taken before the victim is posted
            await env.wait_for(lambda: all(self.job_reads(j) for j in bg),
                               "the blockers' first reads", 200000)
        await self.post([victim])
        await self.reach_phase(victim, kind, phase)
        await self.abort_queue(qa)
        if phase == "unfetched":
            await self.unfetched(victim)
        await env.wait_jobs([victim] + bg, max_cycles=1_000_000)
        await self.wait_qstatus(qa, "ABORTED", "the abort")
        await self.regs.write("QSTATUS", self.regs.map.pack("QSTATUS", ABORTED=1), qa)
        rec = victim.expect.observed
        if phase in ("queued", "unfetched") and self.job_reads(victim):
            raise AssertionError(f"a job aborted before dispatch read its source "
                                 f"({self.job_reads(victim)} bursts)")
        if rec is not None and phase == "queued" and rec["produced"]:
            raise AssertionError(f"a job aborted before dispatch wrote {rec['produced']} bytes")
        if ctx_before is not None and bytes(host.read(ctx, CTX_BYTES)) != ctx_before:
            raise AssertionError("the aborted stateful job changed its context record")
        follow = [self.dec_job("follow", qa), self.cmp_job("follow_cmp", qa, self.data(1500))]
        await self.post(follow)
        await env.wait_jobs(follow, max_cycles=1_000_000)
        self.logger.info(f"abort of a {kind} job at phase {phase}: "
                         f"{'no record' if rec is None else rec['produced']} produced")

    def blockers(self, kind):
        """Jobs of queue B that hold every engine the victim needs, so that the victim's
        descriptor is fetched but not dispatched."""
        cfg = self.env.cfg
        if kind in ("compress", "multi"):
            return [self.cmp_job(f"block_{i}", self.qb, self.data(30000), huff="dynamic")
                    for i in range(cfg.num_cmp_lanes)]
        return [self.dec_job(f"block_{i}", self.qb, 40000, 0, "default", "raw")
                for i in range(cfg.num_inf_lanes)]

    async def unfetched(self, victim):
        """With CTRL.ENABLE 0 the victim's descriptor is never fetched: the abort skips it
        (doc/units/queue_manager.rst, "Enable, drain and abort"), so it gets no record; the
        queue reads aborted, QHEAD equals QTAIL; dispatch is then enabled again."""
        qa = self.qa
        await self.wait_qstatus(qa, "ABORTED", "the abort of an unfetched descriptor")
        self.env.cmpl_sb.drop(victim.expect)
        head = await self.regs.read("QHEAD", qa)
        tail = await self.regs.read("QTAIL", qa)
        if head != tail:
            raise AssertionError(f"QHEAD {head}, QTAIL {tail} after the abort")
        await self.regs.write("CTRL", 1)
        await self.env.clocks.cycles(2000)
        if victim.expect.observed is not None:
            raise AssertionError("a record was written for a descriptor that the abort skipped")

    async def abort_victim(self, kind, phase):
        qa = self.qa
        if kind == "compress":
            return self.cmp_job("victim", qa, self.data(30000), huff="dynamic")
        if kind == "multi" and phase == "move":
            return self.spill_job("victim")[0]
        if kind == "multi":
            src = gen_inf_cases.case("mix512k.bin")[:140000]
            return self.cmp_job("victim", qa, src, huff="fixed", lanes=2, prime=1024,
                                fmt="raw")
        if kind == "decompress":
            return self.dec_job("victim", qa, 30000, 0, "default", "raw")
        if kind == "stateful":
            jobs, _ = self.stream_jobs(qa, 40000, 0, "default", "zlib")
            await self.post(jobs[:1])
            await self.env.wait_jobs(jobs[:1])
            return jobs[1]
        if kind == "gather":
            job, _ = self.make_gather("victim", qa, size=30000, pieces=20)
            return job
        raise ValueError(f"kind {kind}")

    def source_ranges(self, job) -> list:
        """The host-memory ranges ``job`` reads its source from: ``src_len`` bytes at
        ``src_addr``, or for a gather job its list and the elements it names
        (doc/descriptors.rst, "Gather list")."""
        desc = job.final_desc
        lo = desc["src_addr"]
        if not desc["flags"] & FLAG_GATHER:
            return [(lo, lo + desc["src_len"])]
        size = GATHER_ENTRY_BYTES * desc["gather_count"]
        entries = unpack_gather_list(bytes(self.host.read(lo, size)))
        return [(lo, lo + size)] + [(addr, addr + n) for addr, n, _ in entries if n]

    def job_reads(self, job) -> int:
        ranges = self.source_ranges(job)
        return sum(1 for _, _, addr in self.host.ar_log
                   if any(lo - 64 < addr < hi for lo, hi in ranges))

    async def reach_phase(self, job, kind, phase):
        env = self.env
        host = self.host
        desc = job.final_desc
        gjob = job.guard
        if phase == "unfetched":
            await env.clocks.cycles(300)
            return
        if phase == "queued":
            state = env.driver.queues[job.queue]
            slot = state.ring_base + 64 * ((state.tail - 1) % state.ring_entries)
            await env.wait_for(lambda: any(a == slot for _, _, a in host.ar_log),
                               "the victim's descriptor fetch", 200000)
            await env.clocks.cycles(400)
            return
        if phase == "reads":
            ranges = self.source_ranges(job)
            await env.wait_for(lambda: any(host.reads_in_range(lo - 64, hi) > 0
                                           for lo, hi in ranges),
                               "the victim's source reads in flight", 200000)
            return
        if phase == "writes":
            await env.wait_for(lambda: gjob.high is not None,
                               "the victim's first destination write", 400000)
            return
        if phase == "move":
            dst = desc["dst_addr"]
            await env.wait_for(lambda: host.reads_in_range(dst, dst + desc["dst_cap"]) > 0,
                               "a move's reads in flight", 800000)
            return
        raise ValueError(f"phase {phase}")

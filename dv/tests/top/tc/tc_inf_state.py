"""Stateful decompress: streams cut into jobs that carry the stream through a context record."""

import zlib

import pyuvm

import gen_state_cases
from amp_base_test import AmpBaseTest
from amp_dispatch_log import AmpDispatchLog
from amp_dst_guard import AmpDstGuard
from amp_job import FORMATS, AmpJob
from amp_mem_alloc import AmpMemAlloc
from ampmodel.context import (CTX_BYTES, StreamState, expected_record, record_problems,
                              unpack_record)
from ampmodel.records import ErrCode, stateful_flags
from gen_inf_cases import WBITS


def position(index: int, count: int) -> str:
    if count == 1:
        return "whole"
    return "first" if index == 0 else "last" if index == count - 1 else "middle"


class Stream:
    """One stream's jobs: its parts, its context record's address and the model's state."""

    def __init__(self, test, case: dict, queue: int):
        self.case = case
        self.name = case["name"]
        self.fmt = case["fmt"]
        self.parts = gen_state_cases.parts(case["stream"], case["cuts"])
        self.queue = queue
        self.ctx = test.env.alloc.alloc("ctx", CTX_BYTES, 64)
        self.state = StreamState(FORMATS[self.fmt], queue)
        self.jobs = []
        self.next = 0
        self.rng = test.rng

    def done(self) -> bool:
        return self.next >= len(self.parts)

    def job(self) -> AmpJob:
        i = self.next
        part = self.parts[i]
        job = AmpJob(f"{self.name}_{i}", op="decompress", queue=self.queue, fmt=self.fmt,
                     src=part, flags=stateful_flags(position(i, len(self.parts))),
                     ctx_addr=self.ctx, dst_cap=len(self.case["data"]) + 64,
                     src_offset=self.rng.randrange(64), dst_offset=self.rng.randrange(64))
        job.stream = self.state
        job.stream_index = i
        self.next += 1
        self.jobs.append(job)
        return job


@pyuvm.test()
class TcInfState(AmpBaseTest):
    """Stateful decompress jobs (doc/descriptors.rst, doc/units/inflate_lane.rst, "Context
    record"). ``mode``:

    * "cuts": the cases ``first`` to ``last`` (exclusive) of gen_state_cases.cut_cases()
      (``purpose_only``: those with cuts placed on purpose; ``group``: "static" the streams
      with stored and fixed blocks only, "dynamic" those with a dynamic block): every
      stream on a queue of its own, ``streams`` at a time, their jobs posted in rounds (one job
      of each open stream, then the records awaited), so that streams interleave over the
      queues and the lanes. ``one_queue``: every stream on queue 0, interleaved there;
      ``together``: every job of the group posted at once (the engine orders the jobs of one
      record).
    * "lanes" (two inflate lanes): one stream whose odd jobs are posted while a long job of
      another queue holds lane 0, so that they run on lane 1 and the even ones on lane 0
      (the lowest-numbered idle lane takes a job); checked from the cycle of each odd job's
      first record read, which must fall between the long job's first source read and its
      completion record.
    * "reject": middle jobs on a record whose header was corrupted after the stream's first
      job (one byte changed, the whole header random), on a record that no job has written,
      on the record from another queue, and after the stream's last job (closed): each
      completes with CTX_INVALID, writes nothing to its destination and leaves the record
      as it was; the stream then goes on from the restored record to its end.
    * "figure": the cycles to restore and to save a context with a full history
      (run_figure).

    Every record and output is checked against the model (the scoreboards, through
    ampmodel.context); after each job that leaves the stream open the context record's
    fields that the stream decides are compared with ampmodel.context.expected_record; each
    stream's outputs, concatenated, must be Python's zlib's inflate of the whole stream; no
    job writes past its produced bytes (AmpDstGuard), and every context-record write lies in
    the record of a posted stateful job."""

    max_cycles = 4_000_000

    async def body(self):
        self.rng = self.env.rng
        self.guard = AmpDstGuard(self.env.host)
        self.ctx_ranges = []
        self.env.host.write_listeners.append(self._on_write)
        self.problems = []
        mode = self.params.get("mode", "cuts")
        if mode == "cuts":
            await self.run_cuts()
        elif mode == "lanes":
            await self.run_lanes()
        elif mode == "reject":
            await self.run_reject()
        elif mode == "figure":
            await self.run_figure()
        else:
            raise AssertionError(f"unknown mode {mode}")
        for text in self.problems:
            self.env.data_sb.error(text)

    # -- checks -----------------------------------------------------------------------------

    def _on_write(self, txn):
        if AmpMemAlloc.region_of(txn.addr) != "ctx":
            return
        for addr, chunk in txn.ops:
            if not any(lo <= addr and addr + len(chunk) <= hi for lo, hi in self.ctx_ranges):
                self.problems.append(f"context-region write of {len(chunk)} bytes at "
                                     f"0x{addr:x} outside every posted context record")

    def check_record(self, stream: Stream, want: dict):
        """The context record after a job, against the model's (ampmodel.context)."""
        raw = bytes(self.env.host.read(stream.ctx, CTX_BYTES))
        for text in record_problems(raw, want):
            self.problems.append(f"{stream.name} after job {stream.next - 1}: context record "
                                 f"{text}")

    def check_stream(self, stream: Stream):
        got = b""
        for job in stream.jobs:
            rec = job.expect.observed
            if rec is None:
                self.problems.append(f"{job.get_name()}: no completion record")
                return
            got += bytes(self.env.host.read(job.final_desc["dst_addr"], rec["produced"]))
        want = zlib.decompress(stream.case["stream"], WBITS[stream.fmt])
        if got != want:
            self.problems.append(f"{stream.name}: the {len(stream.jobs)} jobs' outputs, "
                                 f"{len(got)} bytes, are not Python's zlib's {len(want)}")

    def check_guard(self, jobs):
        for job in jobs:
            for text in self.guard.check(job):
                self.problems.append(text)

    async def post_round(self, jobs):
        """Posts one job of each stream, waits for their records, checks the guard."""
        self.guard.watch(jobs)
        for job in jobs:
            self.ctx_ranges.append((job.desc["ctx_addr"], job.desc["ctx_addr"] + CTX_BYTES))
        await self.post(jobs)
        wants = [expected_record(job.stream) if getattr(job, "stream", None) else None
                 for job in jobs]
        await self.env.wait_jobs(jobs, max_cycles=800000)
        self.check_guard(jobs)
        return wants

    # -- modes ------------------------------------------------------------------------------

    async def run_cuts(self):
        cases = gen_state_cases.cut_cases()
        first = int(self.params.get("first", 0))
        last = int(self.params.get("last", len(cases)))
        cases = cases[first:last]
        if self.params.get("purpose_only"):
            cases = [c for c in cases if c["kinds"]]
        group = self.params.get("group")
        if group:
            cases = [c for c in cases if c["dynamic"] == (group == "dynamic")]
        if not cases:
            raise AssertionError(f"no cut cases in [{first}, {last})")
        one_queue = bool(self.params.get("one_queue"))
        width = int(self.params.get("streams", 4))
        queues = [0] if one_queue else self.queues(min(width, self.env.cfg.num_queues))
        await self.setup(queues, ring_log2=5)
        jobs = 0
        together = bool(self.params.get("together"))
        for start in range(0, len(cases), width):
            group = [Stream(self, case, queues[i % len(queues)])
                     for i, case in enumerate(cases[start:start + width])]
            if together:
                jobs += await self.post_together(group)
                continue
            while not all(s.done() for s in group):
                open_streams = [s for s in group if not s.done()]
                part = [s.job() for s in open_streams]
                wants = await self.post_round(part)
                jobs += len(part)
                for stream, want in zip(open_streams, wants):
                    if len(stream.parts) > 1:
                        self.check_record(stream, want)
            for stream in group:
                self.check_stream(stream)
        self.logger.info(f"{len(cases)} streams, {jobs} stateful jobs")

    async def post_together(self, group) -> int:
        """Every job of the group's streams posted at once, interleaved (one job of each open
        stream in turn): the engine holds a middle or last job back until the job before it
        on the same record has ended. The records are checked at the end (closed)."""
        part = []
        while not all(s.done() for s in group):
            part += [s.job() for s in group if not s.done()]
        await self.post_round(part)
        for stream in group:
            if len(stream.parts) > 1:
                self.check_record(stream, expected_record(stream.state))
            self.check_stream(stream)
        return len(part)

    async def run_lanes(self):
        if self.env.cfg.num_inf_lanes < 2:
            raise AssertionError("the lanes mode needs two inflate lanes")
        await self.setup([0, 1], ring_log2=5)
        name = self.params.get("stream", "zlib_l6_default_text_random")
        case = next(c for c in gen_state_cases.cut_cases() if c["name"] == name)
        stream = Stream(self, case, 0)
        log = AmpDispatchLog(self.env.host)
        # Literals of fixed codes on random bytes: a long job at one or two bytes a cycle.
        filler_data = gen_state_cases.gen_inf_cases.case("random50000.bin")[:40000]
        filler_stream = gen_state_cases.gen_inf_cases.zlib_stream(filler_data, 1, "fixed",
                                                                   "zlib")
        while not stream.done():
            odd = stream.next % 2 == 1
            if odd:
                filler = AmpJob(f"filler_{stream.next}", op="decompress", queue=1, fmt="zlib",
                                src=filler_stream, dst_cap=len(filler_data) + 64)
                log.watch([filler])
                await self.post([filler])
                await self.env.wait_for(lambda: log.started(filler) is not None,
                                        "the filler's first source read", 100000)
            job = stream.job()
            ctx_reads = []
            self.env.host.read_listeners.append(
                lambda b, lo=stream.ctx: ctx_reads.append(b["cycle"])
                if lo <= b["addr"] < lo + CTX_BYTES else None)
            await self.post_round([job])
            self.env.host.read_listeners.pop()
            want = expected_record(job.stream)
            if odd:
                await self.env.wait_jobs([filler], 800000)
                # A middle or last job reads its record first: its first record read is its
                # start on a lane.
                started = min(ctx_reads) if ctx_reads else None
                if started is None or started >= filler.expect.record_txn.aw_cycle:
                    self.problems.append(f"{job.get_name()}: did not start while the filler "
                                         f"held lane 0 (first read {started}, filler record "
                                         f"{filler.expect.record_txn.aw_cycle})")
            self.check_record(stream, want)
        self.check_stream(stream)

    async def run_reject(self):
        """Each rejected job completes with CTX_INVALID at offset 0 with nothing consumed or
        produced, writes nothing to its destination (AmpDstGuard) and leaves the record as it
        was; a valid job after it on its queue completes normally."""
        queues = self.queues(2)
        await self.setup(queues, ring_log2=5)
        name = self.params.get("stream", "gzip_l6_default_text_random")
        case = next(c for c in gen_state_cases.cut_cases() if c["name"] == name)
        stream = Stream(self, case, queues[0])
        await self.post_round([stream.job()])
        saved = bytes(self.env.host.read(stream.ctx, CTX_BYTES))
        rng = self.rng
        corrupt_head = bytearray(saved)
        corrupt_head[6] ^= 0x01  # the queue byte, with the check word left as it was
        random_head = bytearray(saved)
        random_head[:64] = bytes(rng.randrange(256) for _ in range(64))
        for label, record in (("corrupt header byte", corrupt_head),
                              ("random header", random_head)):
            self.env.host.write(stream.ctx, bytes(record))
            await self.rejected(label, stream.ctx, stream.queue, stream.fmt,
                                stream.parts[stream.next], bytes(record))
            self.env.host.write(stream.ctx, saved)
        blank = self.env.alloc.alloc("ctx", CTX_BYTES, 64)
        self.ctx_ranges.append((blank, blank + CTX_BYTES))
        await self.rejected("record never written", blank, queues[0], stream.fmt,
                            stream.parts[1], bytes(CTX_BYTES))
        # The same record from another queue (the model's stream is of queues[0]).
        job = AmpJob(f"{stream.name}_other_queue", op="decompress", queue=queues[1],
                     fmt=stream.fmt, src=stream.parts[stream.next],
                     flags=stateful_flags("middle"), ctx_addr=stream.ctx, dst_cap=4096,
                     check="status")
        job.stream = stream.state
        await self.post_round([job])
        self.check_rejected(job, "record of another queue", saved)
        while not stream.done():
            await self.post_round([stream.job()])
        self.check_stream(stream)
        closed = bytes(self.env.host.read(stream.ctx, CTX_BYTES))
        # A middle job after the last one: the record is closed (the model knows it).
        job = AmpJob(f"{stream.name}_after_last", op="decompress", queue=stream.queue,
                     fmt=stream.fmt, src=stream.parts[1], flags=stateful_flags("middle"),
                     ctx_addr=stream.ctx, dst_cap=4096, check="status")
        job.stream = stream.state
        await self.post_round([job])
        self.check_rejected(job, "closed record", closed)

    async def rejected(self, label, ctx, queue, fmt, part, record):
        job = AmpJob(f"reject_{label.replace(' ', '_')}", op="decompress", queue=queue,
                     fmt=fmt, src=part, flags=stateful_flags("middle"), ctx_addr=ctx,
                     dst_cap=4096, expect_err=ErrCode.CTX_INVALID, check="status")
        job.stream = None
        await self.post_round([job])
        self.check_rejected(job, label, record)

    def check_rejected(self, job, label, record):
        rec = job.expect.observed
        if rec is None or rec["err_code"] != ErrCode.CTX_INVALID:
            self.problems.append(f"{label}: {job.get_name()} did not complete with "
                                 f"CTX_INVALID: {rec}")
            return
        if rec["consumed"] or rec["produced"] or rec["err_bit_offset"]:
            self.problems.append(f"{label}: CTX_INVALID with consumed {rec['consumed']}, "
                                 f"produced {rec['produced']}, offset {rec['err_bit_offset']}"
                                 f" (want 0, 0, 0)")
        now = bytes(self.env.host.read(job.desc["ctx_addr"], CTX_BYTES))
        if now != record:
            self.problems.append(f"{label}: the rejected job changed the context record")
        self.logger.info(f"{label}: CTX_INVALID as specified")

    async def run_figure(self):
        """Cycles to restore and save a context with a full history: a middle job of 4 bytes
        inside a Huffman block after 32 KiB of output (``strategy`` "default": a dynamic
        block, resume 4; "fixed": a fixed block, resume 3). Restore: from the job's first read of
        its record to its first write of the record (an upper bound: it includes decoding
        the job's 4 bytes and its destination write); save: from that first record write to
        the last record write's response."""
        await self.setup([0], ring_log2=4)
        data = gen_state_cases.gen_inf_cases.case("text100000.txt")[:40000]
        strategy = self.params.get("strategy", "default")
        stream_bytes = gen_state_cases.gen_inf_cases.zlib_stream(data, 6, strategy, "zlib")
        cut = len(stream_bytes) * 9 // 10
        case = {"name": "figure", "fmt": "zlib", "data": data, "stream": stream_bytes,
                "cuts": [cut, cut + 4]}
        stream = Stream(self, case, 0)
        reads = []
        writes = []
        lo, hi = stream.ctx, stream.ctx + CTX_BYTES
        self.env.host.read_listeners.append(
            lambda b: reads.append(b["cycle"]) if lo <= b["addr"] < hi else None)
        self.env.host.write_listeners.append(
            lambda t: writes.append((t.aw_cycle, t.b_cycle)) if lo <= t.addr < hi else None)
        await self.post_round([stream.job()])
        want = expected_record(stream.state)
        self.check_record(stream, want)
        if want.get("hist_valid") != 32768:
            raise AssertionError(f"the first job leaves {want.get('hist_valid')} history bytes,"
                                 f" not 32768")
        del reads[:], writes[:]
        await self.post_round([stream.job()])
        want = expected_record(stream.state)
        self.check_record(stream, want)
        while not stream.done():
            await self.post_round([stream.job()])
        self.check_stream(stream)
        if not reads or not writes:
            raise AssertionError(f"the middle job made {len(reads)} record reads and "
                                 f"{len(writes)} record writes")
        if self.problems or self.env.cmpl_sb.errors or self.env.data_sb.errors:
            raise AssertionError("no figure: the jobs did not complete as the model says")
        restore = min(w[0] for w in writes) - min(reads)
        save = max(w[1] for w in writes) - min(w[0] for w in writes)
        note = (f"middle job, 32768 history bytes, resume {want['resume']}, "
                f"{self.params.get('latency')}-cycle memory")
        self.figures.write(f"inflate_ctx_restore_cycles_{strategy}", restore, "cycles",
                           note=note)
        self.figures.write(f"inflate_ctx_save_cycles_{strategy}", save, "cycles", note=note)

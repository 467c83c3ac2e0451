"""Job trace ring with slow write responses: records dropped at the full record FIFO are
counted in TRACE_RING_HEAD.DROPS and show as gaps in ``seq``."""

import pyuvm

from ampmodel import perf
from ampmodel.records import FLAG_MIDDLE, ErrCode
from amp_job import AmpJob
from tc_dbg_ring import TcDbgRing

RING_LOG2 = 5
JOBS = 20
RING_WRITE_LATENCY = 3000
OTHER_WRITE_LATENCY = 10
# Ring writes are waited for until none has come for this many cycles (two ring latencies
# and more), at most DRAIN_LIMIT cycles after the last completion.
QUIET_CYCLES = 7000
DRAIN_LIMIT = 80000


@pyuvm.test()
class TcDbgRingDrops(TcDbgRing):
    """doc/units/debug_perf.rst (*Job trace ring*): "Completions never wait for the ring: when
    the FIFO is full the record is dropped, TRACE_RING_HEAD.DROPS counts it and ``seq`` shows
    the gap"; the ring is written in completion-record order (per queue the descriptor order).

    A ring of 2**RING_LOG2 records whose write responses come RING_WRITE_LATENCY cycles after
    the last W beat (every other write OTHER_WRITE_LATENCY); RING_EN set; JOBS nops and
    descriptor-error jobs (BAD_OPCODE, BAD_FORMAT, BAD_LEVEL, BAD_FLAGS, expected codes from
    the model) posted together on one queue, so they complete faster than the ring drains.

    Checks, once no ring write has come for QUIET_CYCLES: at least one record dropped (else
    the stimulus missed the case); the k-th ring write goes to slot k; the records' ``seq``
    rise strictly within 1 .. JOBS, and the record with ``seq`` s is that of the s-th job
    (queue, opcode 0xFF for a checked-out job, status, err, job_id, counts, stamps against
    its completion record, as TcDbgRing checks them); DROPS equals JOBS minus the records
    written, IDX the records written; host memory holds the records. The checkers bound in
    the build must hold throughout (a failing assertion stops the simulation)."""

    checked_out = tuple(ErrCode(c) for c in range(ErrCode.BAD_OPCODE, ErrCode.UNSUPPORTED + 1))

    def make_drop_jobs(self, q):
        jobs = []
        for i in range(JOBS):
            kind = i % 5
            if kind == 1:
                job = AmpJob(f"bad_level_{i}", op="compress", queue=q, src=b"ring " * 8,
                             level=5)
            elif kind == 2:
                job = AmpJob(f"bad_opcode_{i}", op=3, queue=q)
            elif kind == 3:
                job = AmpJob(f"bad_flags_{i}", op="compress", queue=q, src=b"ring " * 8,
                             flags=FLAG_MIDDLE)
            elif kind == 4:
                job = AmpJob(f"bad_format_{i}", op="decompress", queue=q, fmt=6,
                             src=b"\x03\x00")
            else:
                job = AmpJob(f"nop_{i}", op="nop", queue=q)
            jobs.append(job)
        return jobs

    async def body(self):
        env = self.env
        regs = env.regs
        self.watch_ring()
        q = self.queues(1)[0]
        await self.setup([q], ring_log2=RING_LOG2)
        await self.enable_ring(RING_LOG2)
        entries = 1 << RING_LOG2
        env.host.set_write_latency(OTHER_WRITE_LATENCY)
        env.host.set_write_latency_range(*self.ring, RING_WRITE_LATENCY)
        jobs = self.make_drop_jobs(q)
        await self.post(jobs, together=True)
        for job in jobs:
            if job.get_name().startswith("bad_") and not job.expect.record["err_code"]:
                raise AssertionError(f"{job.get_name()}: the model gives no descriptor error")
        await env.wait_jobs(jobs, max_cycles=200000)
        await self.drain()
        written = self.check_drop_writes(jobs)
        head = await regs.read("TRACE_RING_HEAD")
        self.expect_eq("TRACE_RING_HEAD.IDX", regs.map.field("TRACE_RING_HEAD", "IDX", head),
                       written % entries)
        self.expect_eq("TRACE_RING_HEAD.DROPS",
                       regs.map.field("TRACE_RING_HEAD", "DROPS", head), JOBS - written)
        self.logger.info(f"{JOBS} completions, {written} records written, "
                         f"DROPS {regs.map.field('TRACE_RING_HEAD', 'DROPS', head)}")
        self.finish()

    async def drain(self):
        waited = 0
        count = len(self.ring_writes)
        quiet = 0
        while quiet < QUIET_CYCLES:
            if waited > DRAIN_LIMIT:
                raise AssertionError(f"ring writes still coming {DRAIN_LIMIT} cycles after "
                                     f"the last completion")
            await self.env.clocks.cycles(500)
            waited += 500
            quiet = 0 if len(self.ring_writes) != count else quiet + 500
            count = len(self.ring_writes)
            self.env.watchdog.kick()

    def check_drop_writes(self, jobs) -> int:
        written = len(self.ring_writes)
        if written >= len(jobs):
            self.fail(f"{written} ring writes for {len(jobs)} completions: no record dropped "
                      f"(the stimulus did not fill the record FIFO)")
        last_seq = 0
        for i, txn in enumerate(self.ring_writes):
            slot_addr = self.ring[0] + perf.TRACE_RECORD_BYTES * i
            if txn.byte_span() != (slot_addr, slot_addr + perf.TRACE_RECORD_BYTES):
                self.fail(f"ring write {i} covers {txn.byte_span()}, want slot {i} at "
                          f"0x{slot_addr:x}")
                continue
            rec = perf.unpack_trace_record(txn.data())
            seq = rec["seq"]
            if not last_seq < seq <= len(jobs):
                self.fail(f"ring write {i}: seq {seq} after {last_seq} (want rising, at most "
                          f"{len(jobs)})")
                continue
            last_seq = seq
            job = jobs[seq - 1]
            self.check_record(f"ring write {i} (seq {seq}, {job.get_name()})", rec, job, seq)
            raw = bytes(self.env.host.read(slot_addr, perf.TRACE_RECORD_BYTES))
            if raw != txn.data():
                self.fail(f"ring slot {i} in memory differs from its write")
        return written

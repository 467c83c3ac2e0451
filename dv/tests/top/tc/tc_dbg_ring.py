"""Job trace ring: one record per completed job in host memory, fields against the jobs'
descriptors and completion records, ring wrap, RING_EN off and on again."""

import pyuvm

from ampmodel import perf
from ampmodel.records import ErrCode, Opcode
from amp_job import AmpJob
from tc_dbg_base import AmpDbgTest, known_compress_input, known_inflate_stream

RING_LOG2 = 2
# The record's end stamp is taken when the queue manager takes the completion, a few cycles
# before the completion record's end stamp (doc/units/debug_perf.rst).
END_SLACK = 64


def _diff(a: int, b: int) -> int:
    """b - a on the 32-bit cycle stamps, as a signed difference."""
    d = (b - a) & 0xFFFFFFFF
    return d - (1 << 32) if d >> 31 else d


@pyuvm.test()
class TcDbgRing(AmpDbgTest):
    """A ring of 2**RING_LOG2 records in the "trace" host region; RING_EN set; six jobs one
    after the other on two queues (compress, decompress, nop, a BAD_LEVEL compress that never
    reaches an engine, compress and decompress again), so the ring wraps once.

    Checks: six ring writes of 32 bytes, record i at slot i mod 2**RING_LOG2 and nothing
    outside the ring; each record's queue, opcode (0xFF for the job the checks ended), status,
    err, job_id, consumed and produced equal the job's descriptor and completion record; start
    equals the record's start stamp, disp lies between start and end (0 for the nop and the
    checked-out job), end is at most END_SLACK cycles before the record's end stamp; seq counts
    1 to 6; TRACE_RING_HEAD.IDX is 6 mod the ring size and DROPS 0; host memory holds the
    newest records. With RING_EN cleared a job writes no record and the head stays; set again,
    the ring restarts: the next record goes to slot 0 with seq 1."""

    # Codes of the jobs that the descriptor checks end (opcode 0xFF in their records).
    checked_out = (ErrCode.BAD_LEVEL,)

    def on_write(self, txn):
        if txn.kind == "trace":
            self.ring_writes.append(txn)

    def make_jobs(self, qa, qb):
        cfg = self.env.cfg
        data = known_compress_input(cfg)[:2048]
        inf_data, stream = known_inflate_stream(3000, seed=5)
        return [
            self.compress_job("ring_cmp_a", qa, data, huff="fixed", level="fast"),
            self.inflate_job("ring_inf_a", qa, stream, len(inf_data)),
            AmpJob("ring_nop_b", op="nop", queue=qb),
            AmpJob("ring_bad_b", op="compress", queue=qb, src=data[:64], fmt="raw", level=5,
                   huff="fixed", expect_err=ErrCode.BAD_LEVEL),
            self.compress_job("ring_cmp_b", qb, data[::-1], huff="dynamic"),
            self.inflate_job("ring_inf_b", qb, stream, len(inf_data)),
        ]

    def watch_ring(self):
        """Start the error list and the list of ring writes (host writes of kind "trace")."""
        self.errors = []
        self.ring_writes = []
        self.env.host.write_listeners.append(self.on_write)

    async def enable_ring(self, log2: int):
        """A ring of 2**log2 records in the "trace" host region (``self.ring``: its bounds),
        programmed into TRACE_RING_BASE and SIZE, then RING_EN set."""
        regs = self.env.regs
        size = perf.TRACE_RECORD_BYTES << log2
        base = self.env.alloc.alloc("trace", size, align=64)
        self.ring = (base, base + size)
        await regs.write("TRACE_RING_BASE_LO", base & 0xFFFFFFC0)
        await regs.write("TRACE_RING_BASE_HI", base >> 32)
        await regs.write("TRACE_RING_SIZE", log2)
        await regs.write("TRACE_CTRL", regs.map.pack("TRACE_CTRL", RING_EN=1))

    async def body(self):
        env = self.env
        self.watch_ring()
        qa, qb = self.queues(2)
        await self.setup([qa, qb])
        await self.enable_ring(RING_LOG2)
        jobs = self.make_jobs(qa, qb)
        await self.run_jobs(jobs)
        await env.clocks.cycles(200)
        self.check_writes(jobs)
        await self.check_head(len(jobs))
        self.check_memory(jobs)
        await self.check_ring_enable(qa, len(jobs))
        self.finish()

    def check_writes(self, jobs):
        entries = 1 << RING_LOG2
        self.expect_eq("ring writes", len(self.ring_writes), len(jobs))
        for i, (txn, job) in enumerate(zip(self.ring_writes, jobs)):
            span = txn.byte_span()
            slot_addr = self.ring[0] + perf.TRACE_RECORD_BYTES * (i % entries)
            if span != (slot_addr, slot_addr + perf.TRACE_RECORD_BYTES):
                self.fail(f"ring write {i} covers {span}, want slot {i % entries} at "
                          f"0x{slot_addr:x}")
                continue
            self.check_record(f"ring write {i} ({job.get_name()})",
                              perf.unpack_trace_record(txn.data()), job, i + 1)

    def check_record(self, what, rec, job, seq):
        desc = job.final_desc
        obs = job.expect.observed
        ran = obs["err_code"] not in self.checked_out
        opcode = desc["opcode"] if ran else perf.TRACE_OPCODE_NOT_RUN
        want = {"queue": job.queue, "opcode": opcode, "status": obs["status"],
                "err": obs["err_code"], "job_id": desc["job_id"], "consumed": obs["consumed"],
                "produced": obs["produced"], "start": obs["start_stamp"], "seq": seq}
        for key, value in want.items():
            if rec[key] != value:
                self.fail(f"{what}: {key} {rec[key]:#x}, want {value:#x} (record {rec})")
        to_end = _diff(rec["end"], obs["end_stamp"])
        if not 0 <= to_end <= END_SLACK:
            self.fail(f"{what}: end {rec['end']} is {to_end} cycles before the completion "
                      f"record's end stamp {obs['end_stamp']}, not 0 to {END_SLACK}")
        if opcode in (Opcode.NOP, perf.TRACE_OPCODE_NOT_RUN):
            if rec["disp"] != 0:
                self.fail(f"{what}: disp {rec['disp']} for a job that no engine took")
        elif not 0 <= _diff(rec["start"], rec["disp"]) <= _diff(rec["start"], rec["end"]):
            self.fail(f"{what}: disp {rec['disp']} not between start {rec['start']} and end "
                      f"{rec['end']}")

    async def check_head(self, count):
        regs = self.env.regs
        head = await regs.read("TRACE_RING_HEAD")
        self.expect_eq("TRACE_RING_HEAD.IDX", regs.map.field("TRACE_RING_HEAD", "IDX", head),
                       count % (1 << RING_LOG2))
        self.expect_eq("TRACE_RING_HEAD.DROPS",
                       regs.map.field("TRACE_RING_HEAD", "DROPS", head), 0)

    def check_memory(self, jobs):
        entries = 1 << RING_LOG2
        newest = {}
        for i, job in enumerate(jobs):
            newest[i % entries] = (i, job)
        for slot, (i, job) in sorted(newest.items()):
            addr = self.ring[0] + perf.TRACE_RECORD_BYTES * slot
            raw = bytes(self.env.host.read(addr, perf.TRACE_RECORD_BYTES))
            self.check_record(f"ring slot {slot} in memory", perf.unpack_trace_record(raw),
                              job, i + 1)

    async def check_ring_enable(self, queue, count):
        regs = self.env.regs
        await regs.write("TRACE_CTRL", 0)
        before = len(self.ring_writes)
        await self.run_jobs([AmpJob("ring_off", op="nop", queue=queue)])
        await self.env.clocks.cycles(200)
        self.expect_eq("ring writes with RING_EN clear", len(self.ring_writes), before)
        await self.check_head(count)
        await regs.write("TRACE_CTRL", regs.map.pack("TRACE_CTRL", RING_EN=1))
        job = AmpJob("ring_on_again", op="nop", queue=queue)
        await self.run_jobs([job])
        await self.env.clocks.cycles(200)
        if len(self.ring_writes) != before + 1:
            self.fail(f"{len(self.ring_writes) - before} ring writes after RING_EN set again")
            return
        txn = self.ring_writes[-1]
        if txn.byte_span() != (self.ring[0], self.ring[0] + perf.TRACE_RECORD_BYTES):
            self.fail(f"first record after RING_EN set again at {txn.byte_span()}, not slot 0 "
                      f"(setting RING_EN from 0 restarts the ring)")
        rec = perf.unpack_trace_record(txn.data())
        self.check_record("first record after RING_EN set again", rec, job, 1)
        head = await regs.read("TRACE_RING_HEAD")
        self.expect_eq("TRACE_RING_HEAD.IDX after one record of the restarted ring",
                       regs.map.field("TRACE_RING_HEAD", "IDX", head), 1)

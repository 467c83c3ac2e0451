"""AXI error responses on chosen beats of one job while other requesters' reads are in flight."""

import random

import pyuvm

import gen_inf_cases
from ampmodel.records import ErrCode
from amp_base_test import AmpBaseTest
from amp_dst_guard import AmpDstGuard
from amp_job import AmpJob
from amp_mem_error import RESP_DECERR, RESP_SLVERR

RESPS = {"SLVERR": RESP_SLVERR, "DECERR": RESP_DECERR}
JOB_CODE = {("src", RESP_SLVERR): ErrCode.RD_SLVERR, ("src", RESP_DECERR): ErrCode.RD_DECERR,
            ("dst", RESP_SLVERR): ErrCode.WR_SLVERR, ("dst", RESP_DECERR): ErrCode.WR_DECERR}

# Bytes of the "mixed" background compress job: with two or more inflate lanes, and with one.
MIXED_CMP_BYTES = 4000
MIXED_CMP_BYTES_ONE_LANE = 16000


@pyuvm.test()
class TcErrAxi(AmpBaseTest):
    """A decompress job on queue A takes one RRESP or BRESP error on a chosen beat of one burst
    (``where``: "src" source read, "dst" destination write, "desc" its descriptor fetch,
    "cmpl" its completion-record write; ``resp``: SLVERR or DECERR) while jobs of queues B
    and C (``bg``: "inflate" for decompress jobs only, "mixed" for a compress job too) keep
    other read requesters busy under a random read latency of 20 to 250 cycles.

    Expected (doc/descriptors.rst, doc/units/queue_manager.rst): a source or destination error
    ends the job with RD_/WR_SLVERR or DECERR at offset 0; a descriptor-fetch error faults the
    queue, and once the fault is cleared the descriptor is fetched again and completes
    normally; a completion-record write error faults the queue with no MSI, and once the fault
    is cleared the queue goes on. In every case the other queues' jobs complete normally and a
    following job on queue A completes normally. The error must have been taken with another
    read burst in flight, and the errored burst's ID must be issued again later."""

    max_cycles = 1_500_000

    def place(self, size: int) -> int:
        return self.env.alloc.alloc("src", size, 64, self.rng.randrange(64))

    def source_job(self, name, queue, data, fmt="gzip", level=0, strategy="default"):
        stream = gen_inf_cases.zlib_stream(data, level, strategy, fmt)
        addr = self.place(len(stream))
        self.env.host.write(addr, stream)
        return AmpJob(name, op="decompress", queue=queue, fmt=fmt, src=stream, src_addr=addr,
                      dst_offset=self.rng.randrange(64))

    def background(self, queues, round_no):
        """A long stored-block job (its source reads run through the victim's error) and a
        fixed-Huffman job, or with ``bg`` "mixed" a compress job in its place. With one
        inflate lane the long job cannot run beside the victim (it runs before or after it),
        so the compress job is the one whose reads are in flight at the error: it is made
        long enough (MIXED_CMP_BYTES_ONE_LANE) to read through the victim's first 3,000
        source bytes."""
        text = gen_inf_cases.case("text100000.txt")
        start = 10000 * round_no
        jobs = [self.source_job(f"bg_long_{round_no}", queues[0],
                                gen_inf_cases.text_binary_mix(40000, 50000 * round_no), "raw")]
        if self.params.get("bg", "inflate") == "mixed":
            size = MIXED_CMP_BYTES if self.env.cfg.num_inf_lanes > 1 \
                else MIXED_CMP_BYTES_ONE_LANE
            jobs.append(AmpJob(f"bg_cmp_{round_no}", op="compress", queue=queues[1],
                               src=text[start + 20000:start + 20000 + size], fmt="raw"))
        else:
            jobs.append(self.source_job(f"bg_fixed_{round_no}", queues[1],
                                        text[start:start + 4000], "zlib", 6, "fixed"))
        return jobs

    async def body(self):
        self.rng = random.Random(self.params.seed)
        env = self.env
        host = env.host
        regs = env.regs
        where = self.params.get("where", "src")
        resp = RESPS[self.params.get("resp", "SLVERR")]
        host.set_read_latency(20, 250)
        host.set_write_latency(2, 40)
        qa, qb, qc = self.queues(3)
        await self.setup([qa, qb, qc], ring_log2=4)
        guard = AmpDstGuard(host)
        lanes = host.read_if.byte_lanes
        block = lanes * env.cfg.axi_max_burst_beats
        data = gen_inf_cases.case("text100000.txt")[30000:36000]
        victim = self.source_job("victim", qa, data, "gzip", 0)
        src = victim.desc["src_addr"]
        if where == "src":
            lo = (src + 3000) // block * block
            err = host.add_error(lo, lo + block, resp, "read", beats={2}, count=1)
            victim.check = "partial"
            victim.expect_err = JOB_CODE[(where, resp)]
        elif where == "dst":
            dst = env.alloc.alloc("dst", len(data) + 256, 64, self.rng.randrange(64))
            victim.desc["dst_addr"] = dst
            victim.dst_cap = len(data) + 256
            lo = (dst + 2000) // block * block
            err = host.add_error(lo, lo + block, resp, "write", count=1)
            # Status fields only: the counts under the model's rules are checked by
            # test_top_err_matrix's inf_dst cases.
            victim.check = "status"
            victim.expect_err = JOB_CODE[(where, resp)]
        elif where == "desc":
            state = env.driver.queues[qa]
            slot = state.ring_base + 64 * (state.tail % state.ring_entries)
            err = host.add_error(slot, slot + 64, resp, "read", count=1)
        elif where == "cmpl":
            cmpl = env.alloc.alloc("cmpl", 32, 32)
            victim.desc["cmpl_addr"] = cmpl
            err = host.add_error(cmpl, cmpl + 32, resp, "write", count=1)
        else:
            raise ValueError(f"where = {where}")
        bg = self.background([qb, qc], 0)
        guard.watch([victim] + bg)
        if env.cfg.num_inf_lanes > 1:
            await self.post(bg[:1] + [victim] + bg[1:], together=True)
        else:  # the victim first on the one inflate lane, beside the compress job
            await self.post([victim] + bg[::-1], together=True)
        self.logger.info(f"victim source 0x{src:x}, error range 0x{err.lo:x}..0x{err.hi:x}")
        if where in ("desc", "cmpl"):
            await self.fault_and_clear(qa, victim, err)
        await env.wait_jobs(bg + [victim], max_cycles=400000)
        if err.hits != 1:
            raise AssertionError(f"the {where} error was taken {err.hits} times, not once")
        if not err.in_flight[0]:
            raise AssertionError("no other read burst was in flight when the error was "
                                 "answered")
        err_cycle = err.cycles[0]
        after = [self.source_job("after_a", qa, data[:2000], "zlib", 6, "fixed")]
        after += self.background([qb, qc], 1)
        guard.watch(after)
        await self.post(after, together=True)
        await env.wait_jobs(after, max_cycles=400000)
        for job in [victim] + bg + after:
            for text in guard.check(job):
                env.data_sb.error(text)
        if where == "src":
            later = [i for c, i, _ in host.ar_log if c > err_cycle]
            if err.ids[0] not in later:
                raise AssertionError(f"ARID {err.ids[0]} of the errored burst was not issued "
                                     f"again after cycle {err_cycle} ({len(later)} later ARs)")
        if victim.expect_err is not None:
            rec = victim.expect.observed
            dst = victim.final_desc["dst_addr"]
            got = bytearray(host.read(dst, rec["produced"]))
            want = bytearray(data[:rec["produced"]])
            if where == "dst":  # the burst that took the error was not written
                for addr in range(max(err.lo, dst), min(err.hi, dst + len(got))):
                    got[addr - dst] = want[addr - dst]
            if rec["produced"] > len(data) or got != want:
                env.data_sb.error(f"victim: the {rec['produced']} bytes produced before the "
                                  f"error are not the start of the original")
        self.logger.info(f"{where} {self.params.get('resp')} at cycle {err_cycle}, ID "
                         f"{err.ids[0]}, {len(err.in_flight[0]) if err.in_flight else 0} other "
                         f"reads in flight; most reads in flight {host.max_reads_in_flight}")
        irq = await regs.read("IRQ_STATUS")
        if victim.expect_err is not None and not regs.map.field("IRQ_STATUS", "JOB_ERR", irq):
            raise AssertionError(f"IRQ_STATUS {irq:#x}: JOB_ERR not set by the failed job")

    async def fault_and_clear(self, q, victim, err):
        """Waits for QSTATUS.FAULT of queue ``q`` after a descriptor-fetch or record-write
        error, checks that the victim has no record yet (fetch) or a failed record and no MSI
        (record write), clears the fault and lets the queue go on."""
        env = self.env
        regs = env.regs
        for _ in range(400):
            status = await regs.read("QSTATUS", q)
            if regs.map.field("QSTATUS", "FAULT", status):
                break
            await env.clocks.cycles(100)
        else:
            raise AssertionError(f"queue {q}: QSTATUS.FAULT not set after the "
                                 f"{self.params.get('where')} error ({err.hits} hits)")
        irq = await regs.read("IRQ_STATUS")
        exp = victim.expect
        if self.params.get("where") == "desc":
            if exp.observed is not None:
                raise AssertionError("a record was written for a descriptor whose fetch failed")
            if not regs.map.field("IRQ_STATUS", "DESC_FAULT", irq):
                raise AssertionError(f"IRQ_STATUS {irq:#x}: DESC_FAULT not set")
        else:
            if exp.record_txn is None or not exp.record_txn.bresp:
                raise AssertionError("queue fault without the failed record write")
            for key in ("status", "err_code", "queue", "flags", "job_id"):
                if exp.observed[key] != exp.record[key]:
                    raise AssertionError(f"failed record write: {key} {exp.observed[key]}, "
                                         f"model {exp.record[key]}")
            done = await regs.read("QDONE_COUNT", q)
            if done != 0:
                raise AssertionError(f"QDONE_COUNT {done} counts the failed record")
            env.cmpl_sb.drop(exp)
        await regs.write("QSTATUS", regs.map.pack("QSTATUS", FAULT=1), q)

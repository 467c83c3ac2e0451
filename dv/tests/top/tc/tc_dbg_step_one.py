"""Block-boundary halt and step with more than one lane: one DBG_STEP runs one block on one
lane, and HALT_BLOCK dispatches no job (doc/units/debug_perf.rst, "Halt and step")."""

import pyuvm

import cmp_inputs
from tc_dbg_base import AmpDbgTest

# Token blocks of each compress job (literals only, so each block holds TB tokens).
BLOCKS = 3
# Cycles after a halt for the closed blocks to pass the table builder (their BLOCKS_DYNAMIC
# count is the builder's answer).
SETTLE = 6000
POLL = 50
# Cycles a job posted under HALT_BLOCK is watched for a dispatch.
WATCH = 4000


@pyuvm.test()
class TcDbgStepOne(AmpDbgTest):
    """``case``:

    * "step_one": two compress jobs of BLOCKS literal blocks (huff dynamic, one lane each)
      on two queues; once the memory has seen both jobs' source reads, HALT_BLOCK is set and
      the block halts (WHERE_BLOCK). Counters count BLOCKS_DYNAMIC of every compression lane.
      After SETTLE cycles the closed blocks are counted; one DBG_STEP is written, the block
      halts again, and after SETTLE cycles the count must be one more (the rule: one step
      runs exactly one block on one lane, not one on every held lane). Then HALT_NONE and
      both jobs complete with the model's output.
    * "no_dispatch": HALT_BLOCK is set with no job and the block halts; the on-chip trace is
      started (TRIG_NONE); a compress job is posted and watched for WATCH cycles, HALTED
      polled every POLL cycles. The rule: under HALT_BLOCK no job is dispatched and HALTED
      means no lane moves, so HALTED stays 1, the trace holds no dispatch entry and the
      memory sees no read of the job's source. Then HALT_NONE and the job completes."""

    max_cycles = 3_000_000

    def job_data(self) -> bytes:
        cfg = self.env.cfg
        return cmp_inputs.make_input(f"literals:{BLOCKS * cfg.TB - cfg.TB // 2}", cfg)

    async def blocks_closed(self) -> int:
        lanes = self.env.cfg.num_cmp_lanes
        values = await self.snapshot_counters(lanes, enable=1)
        return sum(values)

    async def wait_source_reads(self, jobs):
        seen = {id(j): False for j in jobs}

        def listener(burst):
            for job in jobs:
                desc = getattr(job, "final_desc", None)
                if desc and desc["src_addr"] <= burst["addr"] < desc["src_addr"] + desc["src_len"]:
                    seen[id(job)] = True

        self.env.host.read_listeners.append(listener)
        for _ in range(self.max_cycles // POLL):
            if all(seen.values()):
                break
            await self.env.clocks.cycles(POLL)
        self.env.host.read_listeners.remove(listener)
        if not all(seen.values()):
            self.fail("the jobs' source reads were not seen")

    async def step_one(self):
        cfg = self.env.cfg
        if cfg.num_cmp_lanes < 2:
            raise AssertionError("the case needs two compression lanes")
        for lane in range(cfg.num_cmp_lanes):
            await self.select(lane, "BLOCKS_DYNAMIC", lane=lane)
        await self.perf_ctrl(enable=1)
        qa, qb = self.queues(2)
        data = self.job_data()
        jobs = [self.compress_job(f"steps_{q}", q, data, huff="dynamic", level="fast")
                for q in (qa, qb)]
        await self.post(jobs, together=True)
        await self.wait_source_reads(jobs)
        await self.set_halt("HALT_BLOCK")
        if await self.wait_halted("WHERE_BLOCK", "HALT_BLOCK with two jobs"):
            await self.env.clocks.cycles(SETTLE)
            before = await self.blocks_closed()
            if before >= 2 * BLOCKS:
                self.fail(f"{before} blocks closed before the step: the jobs ended first")
            await self.step()
            await self.wait_halted("WHERE_BLOCK", "after one step")
            await self.env.clocks.cycles(SETTLE)
            after = await self.blocks_closed()
            self.logger.info(f"blocks closed: {before} before the step, {after} after it")
            self.expect_eq("blocks run by one DBG_STEP", after - before, 1)
        await self.set_halt("HALT_NONE")
        await self.env.wait_jobs(jobs, self.max_cycles)

    async def no_dispatch(self):
        await self.set_halt("HALT_BLOCK")
        await self.wait_halted("WHERE_BLOCK", "HALT_BLOCK with no job")
        await self.trace_start("TRIG_NONE", 0, 0)
        job = self.compress_job("under_halt", 0, self.job_data(), huff="dynamic", level="fast")
        reads = []
        self.env.host.read_listeners.append(reads.append)
        await self.post([job])
        desc = job.final_desc
        drops = 0
        for _ in range(WATCH // POLL):
            halted, _, _ = await self.halt_status()
            drops += not halted
            await self.env.clocks.cycles(POLL)
        self.env.host.read_listeners.remove(reads.append)
        src = [r for r in reads
               if desc["src_addr"] <= r["addr"] < desc["src_addr"] + desc["src_len"]]
        self.expect_eq("polls of HALTED reading 0 while a job waits under HALT_BLOCK", drops, 0)
        self.expect_eq("source read bursts of a job posted under HALT_BLOCK", len(src), 0)
        regs = self.env.regs
        st = await self.trace_status()
        await regs.write("TRACE_CTRL", 0)
        entries = await self.trace_read(st)
        dispatches = [e for e in entries if e["kind"] == "dispatch"]
        self.expect_eq("dispatch entries while HALT_BLOCK holds", len(dispatches), 0)
        self.expect_eq("job completed under HALT_BLOCK", job.expect.done.is_set(), False)
        await self.set_halt("HALT_NONE")
        await self.env.wait_jobs([job], self.max_cycles)

    async def body(self):
        self.errors = []
        await self.setup(self.queues(2), ring_log2=3)
        await getattr(self, self.params.get("case", "step_one"))()
        self.finish()

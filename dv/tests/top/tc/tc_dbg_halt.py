"""Halt at a job boundary, single step, resume, and halt at a block boundary, on compress and
inflate jobs; outputs against an unhalted run of the same job (doc/registers.rst, DBG)."""

import json
from pathlib import Path

import pyuvm

import cmp_inputs
from ampmodel import perf
from ampmodel.records import Format
from tc_dbg_base import RESP_SLVERR, AmpDbgTest, known_compress_input, known_inflate_stream

HELD_CYCLES = 3000  # cycles a held job must stay without its completion record
BLOCKS = 3  # token blocks of the block-boundary compress job
MAX_STEPS = 40


@pyuvm.test()
class TcDbgHalt(AmpDbgTest):
    """``job``: "compress" or "inflate"; ``where``: "job" or "block".

    Job boundary: the job runs once unhalted (the reference). HALT_JOB is set while the block
    is idle: DBG_STATUS reads HALTED with WHERE_JOB and STATUS.HALTED is 1. While halted the
    debug window reads word 0 of a target of the job's lane kind (OKAY by the map; the answer
    is written to ``result_file``) and two more runs of the job are posted; neither completes
    in HELD_CYCLES. DBG_STEP lets exactly one through: it completes, the other does not in
    HELD_CYCLES more, and the block reads halted again. HALT_NONE resumes: the second
    completes and DBG_STATUS reads not halted; the window then answers SLVERR. Both outputs
    equal the reference's byte for byte (and the model's, through the scoreboards).

    Block boundary: a job of B >= 3 Deflate blocks (compress: BLOCKS token blocks of literals;
    inflate: a zlib stream with a full flush; B from the model) with HALT_BLOCK set before its
    doorbell; the block must halt with WHERE_BLOCK, each DBG_STEP runs one more block, and the
    job completes after B - 1 to B steps, its record never written while halted before the
    step of its last block (after it, the idle lanes read held again: the page); the output
    equals the unhalted reference run's."""

    def make_job(self, name):
        """The job, and in ``self.blocks`` its Deflate blocks (the model's count)."""
        cfg = self.env.cfg
        if self.params.get("job", "compress") == "compress":
            if self.params.get("where") == "block":
                data = cmp_inputs.make_input(f"literals:{BLOCKS * cfg.TB - cfg.TB // 2}", cfg)
                self.blocks = self.model_compress(data, "dynamic", "fast")["total"][
                    ("BLOCKS_DYNAMIC", 0)]
                return self.compress_job(name, 0, data, huff="dynamic", level="fast")
            return self.compress_job(name, 0, known_compress_input(cfg))
        data, stream = self.inflate_input()
        self.blocks = perf.decode_counts(stream, Format.ZLIB)["blocks"]
        return self.inflate_job(name, 0, stream, len(data))

    def inflate_input(self):
        if self.params.get("where") == "block":
            return known_inflate_stream(12000, seed=33)
        return known_inflate_stream()

    def output(self, job) -> bytes:
        rec = job.expect.observed
        return bytes(self.env.host.read(job.final_desc["dst_addr"], rec["produced"]))

    async def body(self):
        self.errors = []
        self.window = {}
        self.env.watchdog.limit = 4 * HELD_CYCLES
        await self.setup([0], ring_log2=3)
        ref = self.make_job("unhalted")
        await self.run_jobs([ref])
        self.reference = self.output(ref)
        if self.params.get("where") == "block":
            await self.halt_block()
        else:
            await self.halt_job()
        if self.params.get("result_file"):
            Path(self.params.get("result_file")).write_text(json.dumps({"window": self.window}))
        self.finish()

    async def held(self, jobs, what) -> bool:
        await self.env.clocks.cycles(HELD_CYCLES)
        done = [j.get_name() for j in jobs if j.expect.done.is_set()]
        if done:
            self.fail(f"{what}: {done} completed while halted")
        return not done

    async def read_window(self, label):
        regs = self.env.regs
        kind = "WIN_HASH" if self.params.get("job", "compress") == "compress" \
            else "WIN_INF_HIST"
        await regs.write("DBG_WIN_SEL", regs.map.pack(
            "DBG_WIN_SEL", TARGET=self.enum("amp_win_target_e", kind), LANE=0))
        await regs.write("DBG_WIN_ADDR", 0)
        value, resp = await regs.read_addr(regs.map.addr("DBG_WIN_DATA"))
        self.window[label] = resp
        return value, resp

    async def halt_job(self):
        await self.set_halt("HALT_JOB")
        await self.wait_halted("WHERE_JOB", "HALT_JOB while idle")
        await self.read_window("halted")
        first = self.make_job("halted_1")
        second = self.make_job("halted_2")
        await self.post([first])
        await self.post([second])
        await self.held([first, second], "two jobs posted under HALT_JOB")
        await self.step()
        await self.env.wait_jobs([first], self.max_cycles)
        await self.held([second], "the second job after one DBG_STEP")
        await self.wait_halted("WHERE_JOB", "after the stepped job")
        await self.set_halt("HALT_NONE")
        await self.env.wait_jobs([second], self.max_cycles)
        halted, where, glob = await self.halt_status()
        self.expect_eq("DBG_STATUS (HALTED, WHERE) and STATUS.HALTED after HALT_NONE",
                       (halted, where, glob), (0, 0, 0))
        _, resp = await self.read_window("running")
        self.expect_eq("DBG_WIN_DATA while not halted", resp, RESP_SLVERR)
        for job in (first, second):
            self.expect_eq(f"{job.get_name()} output equals the unhalted run's",
                           self.output(job) == self.reference, True)

    async def halt_block(self):
        job = self.make_job("block_steps")
        await self.set_halt("HALT_BLOCK")
        await self.post([job])
        steps = 0
        halted_once = False
        while not job.expect.done.is_set() and steps < MAX_STEPS:
            if not await self.wait_halted("WHERE_BLOCK", f"block boundary after {steps} steps"):
                break
            halted_once = True
            if job.expect.done.is_set():
                # The page: a lane with no job is held, so HALTED returns once the job has
                # ended. The record may only be written after the step of its last block:
                # the step count below is checked.
                if steps < self.blocks - 1:
                    self.fail(f"record written while halted at a block boundary ({steps} steps)")
                break
            if steps == 0:
                await self.read_window("halted")
            await self.step()
            steps += 1
            await self.env.clocks.cycles(200)
        await self.set_halt("HALT_NONE")
        await self.env.wait_jobs([job], self.max_cycles)
        if self.blocks < 3:
            self.fail(f"the block-boundary job has {self.blocks} blocks, not 3 or more")
        if halted_once and not self.blocks - 1 <= steps <= self.blocks:
            self.fail(f"job of {self.blocks} blocks completed after {steps} steps")
        self.expect_eq("output of the stepped job equals the unhalted run's",
                       self.output(job) == self.reference, True)
        self.logger.info(f"block steps: {steps}, window answers {self.window}")

"""Base of the inflate-lane tests: reset, one job at a time, checks against the model."""

import json
import os
import traceback
import zlib
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge
from pyuvm import ConfigDB, uvm_test

from ampmodel.config import get_config
from amp_figures import AmpFigures
from inf_env import InfEnv
from inf_job import FMT_CODES, RESULT_FIELDS
from unit_clock import PERIOD_PS, cycle, run_with_watchdog
from unit_params import UnitParams

ERR_UNSUPPORTED = 0x0A
BTYPE_DYNAMIC = 2
# Accept a checked UNSUPPORTED answer on a dynamic stream (see the class).
PENDING = False
SRC_BASE = 0x10_0000_0000
DST_BASE = 0x20_0000_0000


def result_path(build, config: int, module: str) -> Path:
    """The result file of one test module (jobs run, jobs that answered UNSUPPORTED)."""
    return Path(build) / "unit" / f"inflate_cfg{config}" / f"{module}.result.json"


class InfBaseTest(uvm_test):
    """Builds InfEnv for the configuration's bus width, resets the lane from random state and
    runs ``jobs()`` (a list of InfJob) one after another: each job's result (error code,
    consumed, produced, checksum, error bit offset) and written bytes must be the model's,
    and a valid stream's output Python zlib's. For every dynamic block that the decode loop
    reaches, the cycles from the block header (the input position at the header's first bit)
    to the decode start are kept (``header_cycles``). Fails in the check phase on any error,
    exception or watchdog expiry, printing the seed and configuration.

    While PENDING, a job on a dynamic stream may answer UNSUPPORTED; the answer is checked
    (offset 0, nothing consumed, the bytes written the start of the model's output with their
    checksum) and named in the result file (result_path()), from which the pytest side makes
    an expected failure."""

    src_gap = 0.0
    dst_stall = 0.0
    src_latency = 4

    def build_phase(self):
        self.params = UnitParams(type(self).__name__)
        self.cfg = get_config(self.params.config)
        self.rng = self.params.rng
        self.dut = cocotb.top
        ConfigDB().set(None, "*", "DUT", self.dut)
        ConfigDB().set(None, "*", "RNG", self.rng)
        ConfigDB().set(None, "*", "BUS_BYTES", self.cfg.axi_data_w // 8)
        self.env = InfEnv("env", self)
        self.failure = None
        self.errors = []
        self.unsupported = []
        self.done_jobs = []
        self.figures = AmpFigures(self.params.build)
        self.pending = PENDING
        self.result_file = result_path(self.params.build, self.params.config,
                                       type(self).__module__)

    def end_of_elaboration_phase(self):
        self.env.src.gap = self.src_gap
        self.env.src.latency = self.src_latency
        self.env.dst.stall = self.dst_stall

    def jobs(self):
        raise NotImplementedError

    def final_checks(self):
        """Extra checks after all jobs; returns a list of problems."""
        return []

    async def reset(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.job_valid_i.value = 0
        dut.abort_i.value = 0
        dut.done_ready_i.value = 1
        for name in ("job_format_i", "job_flags_i", "job_src_addr_i", "job_src_len_i",
                     "job_dst_addr_i", "job_dst_cap_i"):
            getattr(dut, name).value = 0
        Clock(dut.clk_i, PERIOD_PS, unit="ps").start(start_high=False)
        await ClockCycles(dut.clk_i, 10)
        dut.rst_ni.value = 1
        await ClockCycles(dut.clk_i, 2)

    async def run_job(self, job, index):
        dut = self.dut
        env = self.env
        src = SRC_BASE + index * 0x100000 + self.rng.randrange(64)
        dst = DST_BASE + index * 0x100000 + self.rng.randrange(64)
        env.src.image[src] = job.stream
        env.probe.clear()
        n_writes = len(env.dst.writes)
        n_beats = len(env.src.first_beat)
        dut.job_format_i.value = int(FMT_CODES[job.fmt])
        dut.job_flags_i.value = 0
        dut.job_src_addr_i.value = src
        dut.job_src_len_i.value = len(job.stream)
        dut.job_dst_addr_i.value = dst
        dut.job_dst_cap_i.value = job.dst_cap
        dut.job_valid_i.value = 1
        while True:
            await RisingEdge(dut.clk_i)
            if int(dut.job_ready_o.value):
                break
        dut.job_valid_i.value = 0
        start = cycle()
        limit = 4000 + 30 * len(job.stream) + 2 * len(job.model["output"])
        while True:
            await RisingEdge(dut.clk_i)
            if int(dut.done_valid_o.value):
                break
            if cycle() - start > limit:
                raise AssertionError(f"{job.name}: no result {limit} cycles after the job was "
                                     f"taken (a hang)")
        job.cycles = cycle() - start
        job.result = {
            "err_code": int(dut.done_err_code_o.value),
            "consumed": int(dut.done_consumed_o.value),
            "produced": int(dut.done_produced_o.value),
            "checksum": int(dut.done_checksum_o.value),
            "err_bit_offset": int(dut.done_err_bit_offset_o.value),
        }
        writes = env.dst.writes[n_writes:]
        if len(writes) > 1:
            self.errors.append(f"{job.name}: {len(writes)} write commands, want at most 1")
        job.output = writes[0][1] if writes else b""
        first_beat = env.src.first_beat[n_beats] if len(env.src.first_beat) > n_beats else start
        self.check(job)
        self.time_blocks(job, first_beat)
        self.done_jobs.append(job)

    def check(self, job):
        got = job.result
        exp = job.expected()
        if (self.pending and job.dynamic and got["err_code"] == ERR_UNSUPPORTED
                and exp["err_code"] != ERR_UNSUPPORTED):
            self.check_unsupported(job)
            return
        for key in RESULT_FIELDS:
            if got[key] != exp[key]:
                self.errors.append(f"{job.name}: {key} = {got[key]:#x}, model {exp[key]:#x}")
        if job.output != job.model["output"]:
            first = next((i for i, (a, b) in enumerate(zip(job.output, job.model["output"]))
                          if a != b), min(len(job.output), len(job.model["output"])))
            self.errors.append(f"{job.name}: {len(job.output)} bytes written differ from the "
                               f"model's {len(job.model['output'])} at byte {first}")
        if job.data is not None and job.output != job.data:
            self.errors.append(f"{job.name}: the output is not the stream's original")

    def check_unsupported(self, job):
        got = job.result
        out = job.model["output"]
        want_ck = zlib.adler32(job.output) if job.fmt == "zlib" else zlib.crc32(job.output)
        if (got["err_bit_offset"] or got["consumed"] or got["produced"] != len(job.output)
                or job.output != out[:len(job.output)] or got["checksum"] != want_ck):
            self.errors.append(f"{job.name}: UNSUPPORTED answer with {got}, {len(job.output)} "
                               f"bytes written (want offset 0, nothing consumed, the start of "
                               f"the model's output and its checksum)")
        self.unsupported.append(job.name)

    def time_blocks(self, job, first_beat):
        """Header and table-build cycles of each dynamic block that the model decodes past
        its header (an error in the header stops the loop before it starts)."""
        if job.result["err_code"] == ERR_UNSUPPORTED:
            return
        probe = self.env.probe
        after = first_beat + 1
        reached = job.model["err_code"] == 0
        for k, (btype, start) in enumerate(job.blocks):
            last_block = k == len(job.blocks) - 1
            if btype != BTYPE_DYNAMIC or (last_block and not reached):
                continue
            t0, t1 = probe.header_cycles(start, after)
            if t0 is None or t1 is None:
                what = ("no input position at the header" if t0 is None
                        else "no decode start after the header")
                self.errors.append(f"{job.name}: block {k} (header at bit {start}): {what}")
                continue
            job.header_cycles.append((k, t1 - t0))
            after = t1

    async def body(self):
        await self.reset()
        for index, job in enumerate(self.job_list):
            await self.run_job(job, index)
        for _ in range(8):
            await RisingEdge(self.dut.clk_i)
        if int(self.dut.busy_o.value):
            self.errors.append("busy_o still high 8 cycles after the last result")

    async def run_phase(self):
        self.raise_objection()
        self.job_list = self.jobs()
        limit = sum(4000 + 30 * len(j.stream) + 2 * len(j.model["output"])
                    for j in self.job_list) + 1000
        finished, error = await run_with_watchdog(self.dut.clk_i, limit, self.body)
        if error:
            self.failure = error
        if not finished:
            self.failure = (f"watchdog: {limit} cycles passed with {len(self.done_jobs)} of "
                            f"{len(self.job_list)} jobs done")
        self.drop_objection()

    def check_phase(self):
        problems = []
        if self.failure:
            problems.append(self.failure)
        problems += self.env.src.errors + self.env.dst.errors + self.errors
        if not self.failure:
            try:
                problems += self.final_checks()
            except Exception:
                problems.append(traceback.format_exc())
        if not self.done_jobs:
            problems.append("no job was checked")
        if self.result_file:
            self.result_file.parent.mkdir(parents=True, exist_ok=True)
            self.result_file.write_text(json.dumps(
                {"jobs": len(self.done_jobs), "unsupported": self.unsupported}))
        if problems:
            head = (f"{type(self).__name__} FAILED at cycle {cycle()}; {self.params}; "
                    f"{len(problems)} problems")
            self.logger.error(head)
            for text in problems[:20]:
                self.logger.error(text)
            raise AssertionError(head + "\n" + "\n".join(str(p) for p in problems[:20]))
        self.logger.info(f"{type(self).__name__} passed: {len(self.done_jobs)} jobs, "
                         f"{len(self.unsupported)} answered UNSUPPORTED, {self.params}")

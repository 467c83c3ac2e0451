"""Reset under traffic: the block recovers and the next jobs complete."""

import random

import pyuvm

import gen_inf_cases
from amp_base_test import AmpBaseTest
from amp_clocks import AmpClocks
from amp_dst_guard import AmpDstGuard
from amp_job import AmpJob
from amp_mem_alloc import AmpMemAlloc


@pyuvm.test()
class TcResetTraffic(AmpBaseTest):
    """``rounds`` times (default 2): jobs on two queues (decompress jobs, and with ``mixed``
    compress jobs too) run under a random read latency of 20 to 200 cycles and back-pressure
    on every AXI channel; at a point chosen by the seed, after the first source reads and data
    writes, both resets are asserted (doc/integration.rst: at least 8 register-clock cycles).
    The jobs in flight are abandoned: no write into their buffers or completion records may
    follow the reset. Then the queues are set up again and a new set of jobs must complete
    normally, with every record and output checked against the model. Last, after the final
    round, a reset with no traffic and one more set of jobs."""

    max_cycles = 2_000_000

    def jobs(self, queues, round_no):
        text = gen_inf_cases.case("text100000.txt")
        out = []
        for i in range(4):
            start = ((round_no * 4 + i) * 6007) % 90000
            data = text[start:start + 2500 + 1000 * i]
            fmt = ("raw", "zlib", "gzip")[i % 3]
            out.append(AmpJob(f"r{round_no}_dec{i}", op="decompress", queue=queues[i % 2],
                              fmt=fmt, src=gen_inf_cases.zlib_stream(data, 6 * (i % 2),
                                                                     "fixed", fmt),
                              src_offset=self.rng.randrange(64),
                              dst_offset=self.rng.randrange(64)))
        if self.params.get("mixed"):
            out.append(AmpJob(f"r{round_no}_cmp", op="compress", queue=queues[0],
                              src=text[start + 1000:start + 4000], fmt="zlib"))
        return out

    def _on_write(self, txn):
        # A burst whose last W beat is taken at the clock edge where the reset is decided was
        # taken before the reset, which is asserted after that edge: it does not follow it.
        if not self.abandoned or txn.w_cycle <= self.reset_cycle:
            return
        for addr, chunk in txn.ops:
            for lo, hi, name in self.abandoned:
                if lo <= addr < hi or lo < addr + len(chunk) <= hi:
                    self.late_writes.append(f"write at 0x{addr:x} ({len(chunk)} B) into "
                                            f"{name} of a job abandoned at the reset: {txn}")

    async def reset_and_setup(self, queues):
        env = self.env
        await env.clocks.reset()
        env.cmpl_sb.flush()
        env.data_sb.flush()
        # The block's cycle counter restarts at reset: the record stamps are checked against
        # the testbench's cycles through a new offset.
        env.stamp_offset = None
        await env.calibrate_stamps()
        await env.regs.write("CTRL", 1)
        await self.setup(queues, ring_log2=4)

    async def body(self):
        self.rng = random.Random(self.params.seed)
        env = self.env
        host = env.host
        host.set_read_latency(20, 200)
        host.set_write_latency(2, 30)
        host.set_backpressure(0.2)
        self.abandoned = []
        self.late_writes = []
        self.reset_cycle = 0
        host.write_listeners.append(self._on_write)
        queues = self.queues(2)
        await self.setup(queues, ring_log2=4)
        guard = AmpDstGuard(host)
        for round_no in range(int(self.params.get("rounds", 2))):
            jobs = self.jobs(queues, round_no)
            await self.post(jobs, together=True)
            writes_before = guard.data_writes
            delay = self.rng.randrange(0, 600)
            await env.wait_for(lambda: guard.data_writes > writes_before
                               and host.reads_in_flight, "first output of the jobs", 100000)
            await env.clocks.cycles(delay)
            in_flight = len(host.reads_in_flight)
            self.reset_cycle = AmpClocks.cycle()
            done = sum(1 for j in jobs if j.expect.done.is_set())
            for job in jobs:
                desc = job.final_desc
                if not job.expect.done.is_set():
                    self.abandoned.append((desc["dst_addr"], desc["dst_addr"] + desc["dst_cap"],
                                           f"the destination of {job.get_name()}"))
                    self.abandoned.append((desc["cmpl_addr"], desc["cmpl_addr"] + 32,
                                           f"the record of {job.get_name()}"))
            self.logger.info(f"round {round_no}: reset {delay} cycles after the first output, "
                             f"{in_flight} reads in flight, {done} of {len(jobs)} jobs done")
            if done == len(jobs):
                raise AssertionError(f"round {round_no}: every job finished before the reset; "
                                     f"no reset under traffic")
            await self.reset_and_setup(queues)
            good = self.jobs(queues, round_no + 10)
            guard.watch(good)
            await self.post(good, together=True)
            await env.wait_jobs(good, max_cycles=400000)
            for job in good:
                for text in guard.check(job):
                    env.data_sb.error(text)
        await self.reset_and_setup(queues)
        last = self.jobs(queues, 20)
        await self.post(last)
        await env.wait_jobs(last, max_cycles=400000)
        for text in self.late_writes[:10]:
            env.data_sb.error(text)
        if any(AmpMemAlloc.region_of(lo) is None for lo, _, _ in self.abandoned):
            raise AssertionError("abandoned buffer outside the memory layout")

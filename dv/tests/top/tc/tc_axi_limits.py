"""Reads and writes outstanding at the AXI4 manager port, driven to the configuration's
limits and counted by the testbench (AmpAxiLimits)."""

import random

import pyuvm

import gen_inf_cases
from amp_base_test import AmpBaseTest
from amp_job import AmpJob
from amp_mem_alloc import AmpMemAlloc


@pyuvm.test()
class TcAxiLimits(AmpBaseTest):
    """``phase`` "reads" or "writes" driven to the configuration's limit (doc/integration.rst,
    "Memory traffic": 64 reads and 32 writes outstanding, bring-up 8 and 4), with the host
    memory taking every address phase at once (no ARREADY hold), so only the block bounds
    what is in flight.

    * Reads: ``rd_latency`` cycles (default 1500) from AR to the first R beat, write responses
      after 2 cycles; every read requester busy at once (below), wanting more read data in
      flight than the limit allows.
    * Writes: reads after 20 cycles, write responses ``wr_latency`` cycles (default 3000)
      after the last W beat; stored-block decompress jobs and a compress job of stored blocks
      write far more bursts within one write latency than the limit allows.
    * Subset: only some requesters busy (below), reads and write responses after
      ``rd_latency`` cycles (default 1000) with no back-pressure: each busy requester reads
      its source as fast as it returns, so together they have more bursts to issue than the
      read limit, and write more bursts within one write latency than the write limit. The
      port must reach both limits with these requesters alone (the requirement's figures
      are the port's, not those of every requester busy at once).

    Expected: the reads and writes outstanding never exceed the limits (checked every cycle)
    and reach them (the most seen equals the limit; both limits in the subset phase); every
    job completes and is checked against the model by the scoreboards. The maximum is written
    as a figure (no target), with the read bursts in flight by buffer region when the most
    reads were seen."""

    max_cycles = 3_000_000

    async def body(self):
        env = self.env
        cfg = env.cfg
        self.limits = env.watch_axi_limits()
        self.limits.describe = self.in_flight_by_region
        phase = self.params.get("phase", "reads")
        queues = self.queues(5)
        await self.setup(queues, ring_log2=4)
        self.text = gen_inf_cases.case("text100000.txt")
        reads = (self.limits.rd_max, cfg.max_rd_outstanding, "reads")
        writes = (self.limits.wr_max, cfg.max_wr_outstanding, "writes")
        if phase == "reads":
            await self.reads(queues)
            checks = [reads]
        elif phase == "subset":
            await self.subset(queues)
            checks = [reads, writes]
        else:
            await self.writes(queues)
            checks = [writes]
        self.logger.info(f"{phase}: {self.limits}; at the most reads: "
                         f"{self.limits.rd_max_what}")
        short = []
        for _, limit, kind in checks:
            got = self.limits.rd_max if kind == "reads" else self.limits.wr_max
            name = phase if phase == kind else f"{phase}_{kind}"
            self.figures.write(f"axi_{name}_outstanding_max_{cfg.name}", got, kind,
                               note=f"limit {limit}")
            if got != limit:
                short.append(f"{kind} outstanding reached {got}, not the limit of {limit}")
        if short:
            raise AssertionError(f"{phase}: {'; '.join(short)} ({self.limits}; at the most "
                                 f"reads: {self.limits.rd_max_what})")

    def in_flight_by_region(self) -> dict:
        """Read bursts in flight at the host memory, counted by buffer region."""
        out = {}
        for burst in self.env.host.reads_in_flight.values():
            region = AmpMemAlloc.region_of(burst["addr"]) or "other"
            out[region] = out.get(region, 0) + 1
        return out

    async def reads(self, queues):
        env = self.env
        cfg = env.cfg
        host = env.host
        noise = random.Random(self.params.seed).randbytes(65536 * 4)
        host.set_read_latency(int(self.params.get("rd_latency", 1500)))
        host.set_write_latency(2)
        inf_queue = queues[3] if len(queues) > 4 else queues[1]
        # Every read requester at once (the subset phase has only some of them): a two-segment
        # job of incompressible bytes under huff = auto (two feeders, two encoder re-reads,
        # then its moves), one-lane jobs of the same kind on the other compression lanes
        # (longer, so that they still read during the moves), a stored-block decompress job
        # for every inflate lane, and nops on a queue of their own posted one by one all
        # along (descriptor fetches).
        jobs = [AmpJob("rd_cmp_multi", op="compress", queue=queues[0], src=noise[:65537],
                       fmt="raw", huff="auto", lanes=2)]
        jobs += [AmpJob(f"rd_cmp_{i}", op="compress", queue=queues[1 + i % 2],
                        src=noise[65536 * (i + 1):65536 * (i + 2)], fmt="raw", huff="auto")
                 for i in range(cfg.num_cmp_lanes - 2)]
        for i in range(cfg.num_inf_lanes):
            data = self.text[20000 * i:20000 * i + 40000]
            jobs.append(AmpJob(f"rd_inf_{i}", op="decompress", queue=inf_queue, fmt="raw",
                               src=gen_inf_cases.zlib_stream(data, 0, "default", "raw")))
        await self.post(jobs, together=True)
        nops = []
        while not all(j.expect.done.is_set() for j in jobs):
            nop = AmpJob(f"rd_nop_{len(nops)}", op="nop", queue=queues[-1])
            nops.append(nop)
            await self.post([nop])
            await env.clocks.cycles(100)
            if len(nops) % 8 == 0:
                await env.wait_jobs(nops, max_cycles=400000)
        await env.wait_jobs(jobs + nops, max_cycles=2_000_000)

    async def writes(self, queues):
        env = self.env
        cfg = env.cfg
        host = env.host
        mix = gen_inf_cases.case("mix512k.bin")
        host.set_read_latency(20)
        host.set_write_latency(int(self.params.get("wr_latency", 3000)))
        jobs = [AmpJob(f"wr_inf_{i}", op="decompress", queue=queues[1], fmt="raw",
                       src=gen_inf_cases.zlib_stream(self.text[30000 * i:30000 * i + 16000],
                                                     0, "default", "raw"))
                for i in range(cfg.num_inf_lanes)]
        jobs.append(AmpJob("wr_cmp", op="compress", queue=queues[0], src=mix[100000:116000],
                           fmt="zlib", huff="stored"))
        await self.post(jobs, together=True)
        await env.wait_jobs(jobs, max_cycles=2_000_000)

    async def subset(self, queues):
        """Only the inflate lanes and ``cmp_lanes`` compression lanes (default 2, at most the
        configuration's) busy: compress jobs of one segment with ``huff = stored`` (the feeder
        reads the whole source as one range and passes it on as literals, so it takes read
        data as fast as it returns) and decompress jobs of stored-block streams (the inflate
        lane copies them through at its read rate). Every other requester is idle after the
        descriptor fetches: no segment mover, no encoder re-read (no ``huff = auto``), no nops.
        The busy requesters' bursts exceed the read limit (each compression lane's source is
        several times its share of the reorder buffer); the read DMA's page caps each requester
        at half the IDs, so at least two requesters are needed."""
        env = self.env
        cfg = env.cfg
        host = env.host
        latency = int(self.params.get("rd_latency", 1000))
        host.set_read_latency(latency)
        host.set_write_latency(int(self.params.get("wr_latency", latency)))
        lanes = min(int(self.params.get("cmp_lanes", 2)), cfg.num_cmp_lanes)
        size = int(self.params.get("cmp_bytes", 24576 if cfg.num_cmp_lanes == 4 else 4096))
        inf_bytes = int(self.params.get("inf_bytes", 16384 if cfg.num_inf_lanes > 1 else 4096))
        noise = random.Random(self.params.seed).randbytes(size * lanes)
        jobs = [AmpJob(f"sub_cmp_{i}", op="compress", queue=queues[i % 2],
                       src=noise[size * i:size * (i + 1)], fmt="raw", huff="stored")
                for i in range(lanes)]
        for i in range(cfg.num_inf_lanes):
            data = self.text[20000 * i:20000 * i + inf_bytes]
            jobs.append(AmpJob(f"sub_inf_{i}", op="decompress", queue=queues[2 + i % 2],
                               fmt="raw",
                               src=gen_inf_cases.zlib_stream(data, 0, "default", "raw")))
        await self.post(jobs, together=True)
        await env.wait_jobs(jobs, max_cycles=2_000_000)

"""More jobs on a queue than its ring holds: the ring wraps several times, records in order."""

import random

import pyuvm

import gen_inf_cases
from amp_base_test import AmpBaseTest
from amp_job import AmpJob

RING_LOG2 = 2  # 4 entries, at most 3 posted
JOBS = 20  # per queue: five times round the ring


@pyuvm.test()
class TcJpRingWrap(AmpBaseTest):
    """Two queues with 4-entry rings each run ``JOBS`` nops, compress and decompress jobs,
    posted in groups of 1 to 3 (never more than 3 posted, doc/descriptors.rst), a ring slot
    written again only once the record of the descriptor it held has been written. The
    completion scoreboard checks every record and its per-queue order; at the end QHEAD and
    QTAIL of each queue read the tail index modulo the ring size and QDONE_COUNT the jobs."""

    max_cycles = 1_500_000

    def make(self, rng, q, i, text):
        kind = rng.choice(("nop", "compress", "decompress"))
        start = rng.randrange(0, 90000)
        data = text[start:start + rng.randint(1, 900)]
        if kind == "nop":
            return AmpJob(f"q{q}_{i}_nop", op="nop", queue=q)
        if kind == "compress":
            return AmpJob(f"q{q}_{i}_cmp", op="compress", queue=q, src=data,
                          fmt=rng.choice(("raw", "zlib", "gzip")))
        fmt = rng.choice(("raw", "zlib", "gzip"))
        return AmpJob(f"q{q}_{i}_dec", op="decompress", queue=q, fmt=fmt,
                      src=gen_inf_cases.zlib_stream(data, 6, "fixed", fmt))

    async def run_queue(self, q, rng, text):
        posted = []
        limit = (1 << RING_LOG2) - 1
        while len(posted) < JOBS:
            group = [self.make(rng, q, len(posted) + k, text)
                     for k in range(min(rng.randint(1, limit), JOBS - len(posted)))]
            # The slot of job n is free for job n + 4 once job n's record is written; at most
            # 3 descriptors posted: wait for job n - 3 before posting job n.
            need = [posted[len(posted) + k - limit] for k in range(len(group))
                    if len(posted) + k - limit >= 0]
            if need:
                await self.env.wait_jobs(need, max_cycles=200000)
            await self.post(group, together=True)
            posted += group
        return posted

    async def body(self):
        import cocotb
        env = self.env
        rng = random.Random(self.params.seed)
        text = gen_inf_cases.case("text100000.txt")
        queues = self.queues(2)
        await self.setup(queues, ring_log2=RING_LOG2)
        tasks = [cocotb.start_soon(self.run_queue(q, random.Random(rng.random()), text))
                 for q in queues]
        jobs = []
        for task in tasks:
            jobs += await task
        await env.wait_jobs(jobs, max_cycles=400000)
        for q in queues:
            await self.check_ring_end(q, JOBS % (1 << RING_LOG2), JOBS)
        self.logger.info(f"{len(jobs)} jobs through 4-entry rings on queues {queues}")

"""A class-1 job posted under a class-0 flood: its latency stays within the stated bound."""

import pyuvm

import gen_inf_cases
from amp_base_test import AmpBaseTest
from amp_dispatch_log import AmpDispatchLog
from amp_job import AmpJob

FLOOD_JOBS = 12  # per class-0 queue
OVERHEAD = 150  # cycles: doorbell to fetch and dispatch, record write (doc latency section)


@pyuvm.test()
class TcJpQmPrio(AmpBaseTest):
    """Three class-0 queues are flooded with equal decompress jobs (one path: the inflate
    lanes); once several of them have started, a decompress job is posted on a class-1 queue.
    doc/units/queue_manager.rst (*Fairness*, reserved slots and the observable) states that
    such a job completes within one class-0 job time plus its own and never waits for the
    class-0 backlog. Checked: its doorbell-to-record latency is at most the longest class-0
    job time (first source read to record write) plus its own job time plus ``OVERHEAD``
    cycles for the fetch, dispatch and record stages; at most one class-0 job per inflate
    lane starts between its doorbell and its own start; and class-0 jobs were still waiting
    when it started (there was a backlog to overtake)."""

    max_cycles = 1_000_000

    async def body(self):
        env = self.env
        lanes = env.cfg.num_inf_lanes
        queues = self.queues(4)
        low, high = queues[:3], queues[3]
        await self.setup(low, ring_log2=5)
        await self.setup([high], ring_log2=4, prio={high: 1})
        data = gen_inf_cases.case("text100000.txt")[20000:20600]
        stream = gen_inf_cases.zlib_stream(data, 6, "fixed", "raw")
        flood = [AmpJob(f"low_q{q}_{i}", op="decompress", queue=q, fmt="raw", src=stream,
                        irq=False) for i in range(FLOOD_JOBS) for q in low]
        hi_job = AmpJob("high", op="decompress", queue=high, fmt="raw", src=stream, irq=False)
        log = AmpDispatchLog(env.host)
        log.watch(flood + [hi_job])
        await self.post(flood, together=True)
        await env.wait_for(lambda: len(log.order) >= 2 * lanes + 2, "the flood to start",
                           100000)
        await self.post([hi_job])
        await env.wait_jobs(flood + [hi_job], max_cycles=800000)
        exp = hi_job.expect
        ring = exp.doorbell_cycle
        start = log.started(hi_job)
        end = exp.record_txn.aw_cycle
        own = end - start
        low_times = [j.expect.record_txn.aw_cycle - log.started(j) for j in flood]
        bound = max(low_times) + own + OVERHEAD
        overtook = [j for j in flood if ring < log.started(j) < start]
        waiting = [j for j in flood if log.started(j) > start]
        self.logger.info(f"class-1 job: doorbell {ring}, start {start}, record {end}: latency "
                         f"{end - ring} cycles, own time {own}; class-0 job times "
                         f"{min(low_times)} .. {max(low_times)}; bound {bound}; class-0 jobs "
                         f"started between its doorbell and its start: {len(overtook)}; "
                         f"class-0 jobs started after it: {len(waiting)}")
        if len(waiting) < 3:
            raise AssertionError(f"only {len(waiting)} class-0 jobs were left when the class-1 "
                                 f"job started: no flood to overtake")
        if len(overtook) > lanes:
            raise AssertionError(f"{len(overtook)} class-0 jobs started between the class-1 "
                                 f"job's doorbell ({ring}) and its start ({start}); at most "
                                 f"{lanes} (one per engine) may")
        if end - ring > bound:
            raise AssertionError(f"class-1 latency {end - ring} cycles over the bound {bound} "
                                 f"(one class-0 job time {max(low_times)} + its own {own} + "
                                 f"{OVERHEAD})")

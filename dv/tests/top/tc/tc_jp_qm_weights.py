"""Deficit round robin: three backlogged queues of one class with weights 1, 2 and 4."""

import pyuvm

import gen_inf_cases
from amp_base_test import AmpBaseTest
from amp_dispatch_log import AmpDispatchLog
from amp_job import AmpJob
from amp_slot_poll import AmpSlotPoll

WEIGHTS = (1, 2, 4)
JOBS = (15, 26, 44)  # per queue: enough that all three stay backlogged for about 60 dispatches
WARMUP = 8  # dispatches before every queue's first fetch has surely landed in the cache


def share_violations(seq, weights, lo, hi):
    """Windows [i, j) of ``seq`` (queue per dispatch) inside [lo, hi) where a queue's count
    D_q differs from D * w_q / W by more than 2 * w_q (doc/units/queue_manager.rst,
    *Fairness*, bound)."""
    total = sum(weights.values())
    bad = []
    for i in range(lo, hi):
        count = dict.fromkeys(weights, 0)
        for j in range(i, hi):
            count[seq[j]] += 1
            d = j + 1 - i
            for q, w in weights.items():
                if abs(count[q] - d * w / total) > 2 * w:
                    bad.append((i, j + 1, q, count[q], d * w / total))
    return bad


@pyuvm.test()
class TcJpQmWeights(AmpBaseTest):
    """Three class-0 queues with QCTRL.WEIGHT 1, 2 and 4, each posted many equal decompress
    jobs at once (one path, the inflate lanes). Dispatch order is taken from each job's first
    source read (AmpDispatchLog). Over the stretch in which all three queues still have
    descriptors to dispatch, skipping the first ``WARMUP`` dispatches, every window of D
    dispatches must give queue q a count D_q with |D_q - D * w_q / W| <= 2 * w_q, the bound of
    doc/units/queue_manager.rst (*Fairness*). The stretch must hold at least 49 dispatches
    (7 rounds), so that plain round robin, which gives w = 4 about 16 of 49 against 28, fails
    it. QSTATUS.SLOTS of each queue is polled (AmpSlotPoll): never above 8, together never above
    12."""

    max_cycles = 1_500_000

    async def body(self):
        env = self.env
        regs = env.regs
        queues = self.queues(3)
        for q, w in zip(queues, WEIGHTS):
            await self.setup([q], ring_log2=6, weight=w)
        data = gen_inf_cases.case("text100000.txt")[10000:10200]
        stream = gen_inf_cases.zlib_stream(data, 6, "fixed", "raw")
        jobs = {q: [AmpJob(f"q{q}_{i}", op="decompress", queue=q, fmt="raw", src=stream,
                           irq=False)
                    for i in range(n)] for q, n in zip(queues, JOBS)}
        log = AmpDispatchLog(env.host)
        flat = [j for q in queues for j in jobs[q]]
        log.watch(flat)
        await self.post(flat, together=True)
        poll = AmpSlotPoll(regs, queues)
        while not all(j.expect.done.is_set() for j in flat):
            await poll.sweep()
            await env.clocks.cycles(100)
            if env.watchdog.fired.is_set():
                raise AssertionError(env.watchdog.reason)
        await env.wait_jobs(flat, max_cycles=1_000_000)
        seq = [j.queue for j in log.order]
        if len(seq) != len(flat):
            raise AssertionError(f"{len(seq)} first source reads seen for {len(flat)} jobs")
        # The stretch ends at the dispatch of the first queue's last job.
        end = min(max(i for i, q in enumerate(seq) if q == qq) for qq in queues) + 1
        weights = dict(zip(queues, WEIGHTS))
        counts = {q: seq[WARMUP:end].count(q) for q in queues}
        self.logger.info(f"dispatch order (queue per dispatch): {seq}")
        self.logger.info(f"backlogged stretch: dispatches {WARMUP} .. {end}, counts {counts} "
                         f"for weights {weights}; {poll}")
        if end - WARMUP < 49:
            raise AssertionError(f"backlogged stretch of only {end - WARMUP} dispatches: "
                                 f"too short to tell the weights")
        bad = share_violations(seq, weights, WARMUP, end)
        if bad:
            i, j, q, got, want = bad[0]
            raise AssertionError(f"{len(bad)} windows outside the bound; first: dispatches "
                                 f"{i} .. {j}, queue {q} (weight {weights[q]}) had {got}, "
                                 f"share {want:.1f} +- {2 * weights[q]}; counts {counts}")
        if max(poll.queue_max.values()) > 8 or poll.total_max > 12 or not poll.stable_sweeps:
            raise AssertionError(f"QSTATUS.SLOTS over the caps (8 a queue, 12 for class 0) "
                                 f"or never read steady: {poll}")

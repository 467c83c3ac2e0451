"""QHEAD read back to back while descriptors of several queues are fetched."""

import cocotb
import pyuvm

from amp_base_test import AmpBaseTest
from amp_job import AmpJob

RING_LOG2 = 5  # 32 entries
JOBS = 24  # nops per queue, posted at once


@pyuvm.test()
class TcJpQmHeadPoll(AmpBaseTest):
    """doc/units/queue_manager.rst (*Ring-word port*): register reads of ``QHEAD`` share the
    ring-word port with the fetch issue's read and head advance, at the lowest priority, and
    are never starved. Four queues (all of bring-up's) each get ``JOBS`` nops posted at once;
    while their descriptors are fetched, the register port reads ``QHEAD`` of the queues in
    turn, back to back, until every record is written.

    Checks: every read answers; on each queue the head read, counted from its index before the
    doorbell, never goes back and never passes the jobs posted; after the last record QHEAD
    and QTAIL read the tail index and QDONE_COUNT the jobs. The completion scoreboard checks
    every record and its order per queue."""

    max_cycles = 600_000

    async def poll(self, queues, start, done_flag, seen):
        regs = self.env.regs
        mask = (1 << RING_LOG2) - 1
        last = {q: 0 for q in queues}
        while not done_flag.is_set():
            for q in queues:
                head = await regs.read("QHEAD", q)
                moved = (head - start[q]) & mask
                if moved < last[q] or moved > JOBS:
                    raise AssertionError(f"queue {q}: QHEAD {head} after {last[q]} fetched "
                                         f"(start {start[q]}, {JOBS} posted)")
                last[q] = moved
                seen[q] = seen.get(q, 0) + 1

    async def body(self):
        env = self.env
        regs = env.regs
        queues = self.queues(4)
        await self.setup(queues, ring_log2=RING_LOG2)
        start = {q: await regs.read("QHEAD", q) for q in queues}
        jobs = [AmpJob(f"q{q}_nop{i}", op="nop", queue=q) for i in range(JOBS) for q in queues]
        done_flag = cocotb.triggers.Event()
        seen = {}
        poller = cocotb.start_soon(self.poll(queues, start, done_flag, seen))
        await self.post(jobs, together=True)
        await env.wait_jobs(jobs, max_cycles=400000)
        done_flag.set()
        await poller
        mask = (1 << RING_LOG2) - 1
        for q in queues:
            await self.check_ring_end(q, (start[q] + JOBS) & mask, JOBS)
        self.logger.info(f"{len(jobs)} nops on queues {queues}; QHEAD reads per queue {seen}")

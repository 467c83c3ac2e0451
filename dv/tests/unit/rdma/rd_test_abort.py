"""Read-DMA test: abort while the aborted ranges' reads are still returning."""

import pyuvm

from rd_item import KIND_ABORT, KIND_IDLE, RdItem
from rd_test_base import RdBaseTest


@pyuvm.test()
class RdAbortTest(RdBaseTest):
    """Requesters 1 and 2 each run four jobs in turn: long ranges, an abort after 0 to 300
    cycles (while bursts are in flight and other requesters take the IDs that are freed), a
    wait for idle, then the next job in another region; the last job is not aborted and must
    arrive whole. No beat of an aborted range may arrive after the abort. The other
    requesters read random ranges throughout."""

    jobs = 4

    def plan(self):
        plans = {}
        for i in range(self.n):
            if i in (1, 2):
                items = []
                for job in range(self.jobs):
                    base = self.fill(i, job=job)
                    items += [self.random_range(base, label=f"a{i}.{job}.{k}") for k in range(4)]
                    if job < self.jobs - 1:
                        items.append(self.delay(self.rng.randint(0, 300)))
                        items.append(RdItem("abort", KIND_ABORT))
                        items.append(RdItem("wait_idle", KIND_IDLE))
                plans[i] = items
            else:
                base = self.fill(i)
                plans[i] = [self.random_range(base, label=f"req{i}.{k}") for k in range(16)]
        return plans

    def final_checks(self):
        sb = self.env.scoreboard
        if sb.aborted == 0:
            return ["no range was cancelled by an abort"]
        return []

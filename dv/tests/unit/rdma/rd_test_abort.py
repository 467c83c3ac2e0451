"""Read-DMA test: abort while the aborted ranges' reads are still returning."""

import pyuvm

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
        return self.abort_plan(self.jobs, False, "a")

    def final_checks(self):
        sb = self.env.scoreboard
        if sb.aborted == 0:
            return ["no range was cancelled by an abort"]
        return []

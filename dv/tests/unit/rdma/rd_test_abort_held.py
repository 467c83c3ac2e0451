"""Read-DMA test: abort while a beat is offered and held."""

import pyuvm

from rd_test_base import RdBaseTest


@pyuvm.test()
class RdAbortHeldTest(RdBaseTest):
    """doc/units/read_dma.rst (*Errors and abort*): the response register is cleared in the
    cycle after the abort pulse. Requesters 1 and 2 each run four jobs in turn: long ranges,
    then rsp_ready held low until a beat is offered and the abort pulsed while that beat is
    held, a wait for idle, then the next job in another region; the last job is not aborted
    and must arrive whole. No beat of an aborted range may arrive after the abort, and the held
    beat may vanish only in the cycle after the pulse (the monitor's hold check). The other
    requesters read random ranges throughout. The driver waits for the beat before each pulse,
    so every abort meets one (a beat that never came would end the run at the watchdog)."""

    jobs = 4

    def plan(self):
        return self.abort_plan(self.jobs, True, "h")

    def final_checks(self):
        sb = self.env.scoreboard
        if sb.aborted == 0:
            return ["no range was cancelled by an abort"]
        return []

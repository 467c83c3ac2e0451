"""Checksum-combine test: back-to-back requests, with and without result back-pressure."""

from cocotb.triggers import FallingEdge
import pyuvm

from cc_cases import random_cases
from cc_test_base import CcBaseTest

ISSUE_INTERVAL = 66  # one combine per 66 cycles when results are taken at once


@pyuvm.test()
class CcBackToBackTest(CcBaseTest):
    """60 random requests offered with no gap and results taken at once: every result
    correct, and each request taken one issue interval after the one before; then 60 more
    with res_ready_i low in half of the cycles."""

    cycle_limit = 30000

    async def body(self):
        sb = self.env.scoreboard
        await self.run_items(random_cases(self.rng, 60))
        await self.drain()
        takes = [t for t, _ in sb.cycles]
        gaps = {b - a for a, b in zip(takes, takes[1:])}
        if gaps != {ISSUE_INTERVAL}:
            sb.errors.append(f"back-to-back requests taken {sorted(gaps)} cycles apart, not "
                             f"{ISSUE_INTERVAL}")
        self.env.driver.hold = 0.5
        await self.run_items(random_cases(self.rng, 60, gap_max=2))
        await self.drain()
        await FallingEdge(self.pins.clk)

"""Checksum-combine test: clear_i during a combine and while a result is held."""

from cocotb.triggers import FallingEdge, ReadOnly
import pyuvm

from cc_cases import random_cases
from cc_test_base import CcBaseTest


@pyuvm.test()
class CcClearTest(CcBaseTest):
    """A request, then clear_i a random 1 to 40 cycles after it was taken (during the combine
    or while its result is held under back-pressure), then a new request whose result must be
    its own; repeated 20 times. The monitor checks that the unit is idle the cycle after the
    clear and that no result of a cleared combine appears."""

    cycle_limit = 30000
    hold = 0.7

    async def body(self):
        pins = self.pins
        sb = self.env.scoreboard
        mon = self.env.monitor
        for item, follow in zip(random_cases(self.rng, 20), random_cases(self.rng, 20)):
            taken = mon.taken
            results = mon.results
            await self.run_items([item])
            while mon.taken == taken:
                await FallingEdge(pins.clk)
            for _ in range(self.rng.randint(1, 40)):
                await FallingEdge(pins.clk)
                await ReadOnly()
                if mon.results != results:
                    break
            if mon.results == results:
                await FallingEdge(pins.clk)
                pins.clear.value = 1
                await FallingEdge(pins.clk)
                pins.clear.value = 0
                sb.drop_oldest(item)
            await self.run_items([follow])
            await self.drain()

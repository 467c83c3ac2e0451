"""Base of the checksum-combine tests: environment, clock and reset, end checks."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge
from pyuvm import ConfigDB, uvm_test

from cc_env import CcEnv
from cc_pins import CcPins
from cc_seq import CcSeq
from unit_clock import PERIOD_PS, run_with_watchdog
from unit_params import UnitParams


class CcBaseTest(uvm_test):
    """Starts the clock, resets the unit from random state, runs ``body()`` and waits until
    every expected result has been checked; fails on any monitor or scoreboard error, an
    exception, or more than ``cycle_limit`` cycles. ``hold`` is the share of cycles with
    res_ready_i low."""

    cycle_limit = 20000
    hold = 0.0

    def build_phase(self):
        self.params = UnitParams(type(self).__name__)
        self.rng = self.params.rng
        self.dut = cocotb.top
        self.pins = CcPins(self.dut)
        ConfigDB().set(None, "*", "PINS", self.pins)
        ConfigDB().set(None, "*", "RNG", self.rng)
        self.env = CcEnv("env", self)

    def end_of_elaboration_phase(self):
        self.env.driver.hold = self.hold

    async def body(self):
        raise NotImplementedError

    async def run_items(self, items):
        await CcSeq("seq", items, self.env.scoreboard).start(self.env.seqr)

    async def drain(self):
        while self.env.scoreboard.queue:
            await FallingEdge(self.pins.clk)

    async def run_phase(self):
        self.raise_objection()
        pins = self.pins
        pins.idle_inputs()
        cocotb.start_soon(Clock(pins.clk, PERIOD_PS, unit="ps").start())
        pins.rst_n.value = 0
        await ClockCycles(pins.clk, 5)
        await FallingEdge(pins.clk)
        pins.rst_n.value = 1

        async def main():
            await self.body()
            await self.drain()

        self.finished, self.error = await run_with_watchdog(pins.clk, self.cycle_limit, main)
        self.drop_objection()

    def check_phase(self):
        problems = []
        if self.error:
            problems.append(self.error)
        if not self.finished:
            problems.append(f"not finished in {self.cycle_limit} cycles; "
                            f"{len(self.env.scoreboard.queue)} results outstanding")
        problems += self.env.monitor.errors + self.env.scoreboard.errors
        if not self.env.scoreboard.checked:
            problems.append("no result checked")
        head = f"{type(self).__name__}, {self.params}"
        if problems:
            raise AssertionError(head + "\n" + "\n".join(str(p) for p in problems[:20]))
        self.logger.info(f"{head}: {self.env.scoreboard.checked} results checked")

"""Clocks, resets and the cycle count of the core clock for the top-level testbench."""

from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, RisingEdge, Timer

CORE_PERIOD_PS = 2000  # clk_i, 500 MHz
REG_PERIOD_PS = 5000  # reg_clk_i, 200 MHz
REG_PHASE_PS = 1300  # reg_clk_i starts out of phase with clk_i (the clocks are asynchronous)


class AmpClocks:
    """Starts clk_i and reg_clk_i, drives both resets and converts time to core cycles.

    Cycle numbers are ``round(time / 2 ns)`` (never ``int``: later events start a fraction of a
    step later), so they are exact and independent of the host.
    """

    def __init__(self, dut):
        self.dut = dut
        self.core_clk = dut.clk_i
        self.reg_clk = dut.reg_clk_i
        self._started = False

    async def start(self):
        if self._started:
            return
        self._started = True
        # A falling edge on both resets before the first clock edge: the reset synchronizers
        # (asynchronous assertion) clear at once, whatever their random initial state, so no
        # clock edge sees a synchronized reset that is high by chance.
        self.dut.rst_ni.value = 1
        self.dut.reg_rst_ni.value = 1
        await Timer(1, unit="ps")
        self.dut.rst_ni.value = 0
        self.dut.reg_rst_ni.value = 0
        await Timer(1, unit="ps")
        Clock(self.core_clk, CORE_PERIOD_PS, unit="ps").start(start_high=False)
        await Timer(REG_PHASE_PS, unit="ps")
        Clock(self.reg_clk, REG_PERIOD_PS, unit="ps").start(start_high=False)

    @staticmethod
    def cycle() -> int:
        """The current core cycle (time / 2 ns, rounded)."""
        return round(get_sim_time(unit="ps") / CORE_PERIOD_PS)

    @staticmethod
    def reg_to_core(reg_cycles: int) -> int:
        return round(reg_cycles * REG_PERIOD_PS / CORE_PERIOD_PS)

    async def reset(self, reg_cycles: int = 16):
        """Assert both resets together for ``reg_cycles`` register-clock cycles (at least 8,
        doc/integration.rst), then release them and wait for the synchronizers."""
        await self.start()
        self.dut.rst_ni.value = 0
        self.dut.reg_rst_ni.value = 0
        await ClockCycles(self.reg_clk, max(8, reg_cycles))
        await RisingEdge(self.core_clk)
        self.dut.rst_ni.value = 1
        await RisingEdge(self.reg_clk)
        self.dut.reg_rst_ni.value = 1
        await ClockCycles(self.core_clk, 8)

    async def cycles(self, n: int):
        if n > 0:
            await ClockCycles(self.core_clk, n)

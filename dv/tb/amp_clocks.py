"""Clocks, resets and the cycle count of the core clock for the top-level testbench."""

from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, RisingEdge, Timer, Waitable

CORE_PERIOD_PS = 2000  # clk_i, 500 MHz
REG_PERIOD_PS = 5000  # reg_clk_i, 200 MHz
REG_PHASE_PS = 1300  # reg_clk_i starts out of phase with clk_i (the clocks are asynchronous)


class CoreCycles(Waitable):
    """``await CoreCycles(clk_i, n)`` resumes just after the n-th rising edge of clk_i from
    now, as ``ClockCycles(clk_i, n)`` does, but without resuming at every edge on the way
    (cocotb's ClockCycles awaits each edge, one coroutine resumption a cycle for every
    waiter): a timer to a quarter period before the n-th edge, then that edge. The edges are
    those of the clock AmpClocks started (rising half a period after its start); without it
    (a unit bench with its own clock) this is ClockCycles. Each wait checks that it resumed
    at the edge it computed, so a clock that does not run as assumed fails the test."""

    def __init__(self, clock, num_cycles: int):
        self._clock = clock
        self._num_cycles = num_cycles

    async def _wait(self):
        edge = RisingEdge(self._clock)
        start = AmpClocks.core_start_ps
        n = self._num_cycles
        if start is None or n < 3 or self._clock is not AmpClocks.core_clock:
            for _ in range(n):
                await edge
            return self
        now = get_sim_time(unit="ps")
        first = start + CORE_PERIOD_PS // 2
        # Rising edges up to now (an edge at this very time has happened: the testbench
        # runs after the edge it woke on).
        done = (now - first) // CORE_PERIOD_PS + 1 if now >= first else 0
        target = first + (done + n - 1) * CORE_PERIOD_PS
        await Timer(target - CORE_PERIOD_PS // 4 - now, unit="ps")
        await edge
        if get_sim_time(unit="ps") != target:
            raise AssertionError(f"CoreCycles({n}) from {now} ps woke at "
                                 f"{get_sim_time(unit='ps')} ps, not at the edge at {target} ps")
        return self


class AmpClocks:
    """Starts clk_i and reg_clk_i, drives both resets and converts time to core cycles.

    Cycle numbers are ``round(time / 2 ns)`` (never ``int``: later events start a fraction of a
    step later), so they are exact and independent of the host.
    """

    # The running core clock: its handle and the time it was started (CoreCycles).
    core_clock = None
    core_start_ps = None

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
        AmpClocks.core_clock = self.core_clk
        AmpClocks.core_start_ps = get_sim_time(unit="ps")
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
            await CoreCycles(self.core_clk, n)

"""Cycle watchdog: fails a test that makes no progress for N core cycles."""

from cocotb.triggers import Event
from pyuvm import ConfigDB, uvm_component

from amp_clocks import AmpClocks, CoreCycles

CHECK_EVERY = 500


class AmpWatchdog(uvm_component):
    """Counts core cycles since the last progress (an AXI beat taken or given by the host
    memory, a register access, or a kick). After ``limit`` cycles without progress, or past
    ``max_cycles`` in all, it sets ``fired`` with the reason; the test's waits end on it."""

    def build_phase(self):
        self.limit = 20000
        self.max_cycles = 5_000_000
        self.fired = Event()
        self.reason = None
        self._last_count = -1
        self._last_cycle = 0
        self.kicks = 0

    def connect_phase(self):
        self.env = ConfigDB().get(self, "", "ENV")

    def kick(self):
        self.kicks += 1

    def _count(self):
        return self.env.host.progress_count + self.kicks

    async def run_phase(self):
        self.logger.info(f"cycle watchdog: fails after {self.limit} cycles without progress "
                         f"or {self.max_cycles} cycles in all")
        clk = self.env.dut.clk_i
        while True:
            await CoreCycles(clk, CHECK_EVERY)
            now = AmpClocks.cycle()
            count = self._count()
            if count != self._last_count:
                self._last_count = count
                self._last_cycle = now
            elif now - self._last_cycle >= self.limit and not self.fired.is_set():
                self.reason = (f"watchdog: no progress for {now - self._last_cycle} cycles "
                               f"(limit N = {self.limit}) at cycle {now}")
                self.fired.set()
            if now >= self.max_cycles and not self.fired.is_set():
                self.reason = f"watchdog: {now} cycles, over the limit of {self.max_cycles}"
                self.fired.set()

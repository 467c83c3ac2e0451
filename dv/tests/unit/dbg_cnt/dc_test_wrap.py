"""Performance counters (amp_dbg_cnt, doc/units/debug_perf.rst, "Performance counters"):
snapshots taken in every cycle around the wrap of a counter's low half and of its whole 64
bits, the overflow flag, and counters beside the wrapping one left alone."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
import pyuvm
from pyuvm import uvm_test

from unit_clock import PERIOD_PS, run_with_watchdog
from unit_params import UnitParams

INC_W = 6  # bits of a source's increment (amp_pkg::EvtBytesW)
HALF = 1 << 32
FULL = 1 << 64
# Increment a cycle of the counting source, and the cycles between counting start and the
# snapshot that the sweep covers (the low half wraps inside them).
INCREMENTS = (1, 5, 32, 63)
SWEEP = 12
# Cycles of increments left before the wrap when counting starts.
BEFORE_WRAP = 5
CYCLE_LIMIT = 200_000


@pyuvm.test()
class DcWrapTest(uvm_test):
    """Counter ``c`` counts source 1, which adds ``inc`` a cycle; counter ``c + 1`` (when the
    configuration has it) counts source 2, adding 1 a cycle. For each ``inc`` of INCREMENTS
    and each offset ``k`` of 0 to SWEEP - 1, in a run of its own: counting disabled, both
    selects written (which zero the counters), counter ``c`` preloaded (low half, then high
    half) to ``P`` = BEFORE_WRAP increments below a wrap of its low half, counting enabled in
    one cycle and a snapshot taken ``k`` cycles later, then counting disabled and both
    snapshots read.

    The rule checked: a snapshot holds the counter's value after a whole number of counted
    cycles, ``V(k) = P + inc * max(0, k - lag)`` with one ``lag`` over the sweep (the pipeline
    from the source to the count), whatever cycle the low half wrapped in; the second counter
    likewise reads ``max(0, k - lag')``. A snapshot that lost the carry pending between the
    halves reads ``2**32`` low. The same sweep with the high half at ``2**32 - 1`` wraps the
    whole counter: ``V(k)`` is then taken modulo ``2**64`` and the counter's overflow flag
    must be set exactly in the runs whose value wrapped, and cleared by ``ovf_clr_i``."""

    def build_phase(self):
        self.params = UnitParams(type(self).__name__)
        self.dut = cocotb.top
        self.problems = []
        self.num_cnt = len(self.dut.ovf_o)
        self.num_src = len(self.dut.src_inc_i) // INC_W

    async def cycle(self, **pins):
        """Drive ``pins`` for one cycle (from a falling edge), then return them to 0."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        for name, value in pins.items():
            getattr(dut, name).value = value
        await FallingEdge(dut.clk_i)
        for name in pins:
            if name not in ("count_en_i", "src_inc_i"):
                getattr(dut, name).value = 0

    async def read(self, idx: int) -> int:
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.rd_en_i.value = 1
        dut.rd_idx_i.value = idx
        await FallingEdge(dut.clk_i)
        dut.rd_en_i.value = 0
        await ReadOnly()
        return int(dut.rd_hi_o.value) << 32 | int(dut.rd_lo_o.value)

    async def run_once(self, cnt: int, inc: int, hi: int, k: int) -> tuple:
        """One run (see the class text); returns (the preload, counter c's snapshot, counter
        c + 1's or None, counter c after counting stopped, c's overflow flag then)."""
        dut = self.dut
        other = cnt + 1 if cnt + 1 < self.num_cnt else None
        await FallingEdge(dut.clk_i)
        dut.count_en_i.value = 0
        await self.cycle(ovf_clr_i=(1 << self.num_cnt) - 1)
        await self.cycle(sel_wr_i=1, sel_idx_i=cnt, sel_src_i=1)
        if other is not None:
            await self.cycle(sel_wr_i=1, sel_idx_i=other, sel_src_i=2)
        preload = hi << 32 | (HALF - BEFORE_WRAP * inc)
        await self.cycle(load_i=1, load_idx_i=cnt, load_hi_i=0, load_data_i=preload % HALF)
        await self.cycle(load_i=1, load_idx_i=cnt, load_hi_i=1, load_data_i=hi)
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.src_inc_i.value = inc << INC_W | 1 << (2 * INC_W)
        dut.count_en_i.value = 1
        for _ in range(k):
            await FallingEdge(dut.clk_i)
        dut.snapshot_i.value = 1
        await FallingEdge(dut.clk_i)
        dut.snapshot_i.value = 0
        dut.count_en_i.value = 0
        await ClockCycles(dut.clk_i, 4)
        value = await self.read(cnt)
        second = await self.read(other) if other is not None else None
        # Increments still in the pipeline when counting stopped may carry the live counter
        # past a wrap after the first snapshot: a second snapshot gives the final value.
        await self.cycle(snapshot_i=1)
        final = await self.read(cnt)
        ovf = int(dut.ovf_o.value) >> cnt & 1
        await FallingEdge(dut.clk_i)
        dut.src_inc_i.value = 0
        return preload, value, second, final, ovf

    async def sweep(self, cnt: int, inc: int, hi: int):
        label = f"counter {cnt}, increment {inc}, high half 0x{hi:08x}"
        runs = []
        for k in range(SWEEP):
            preload, value, second, final, ovf = await self.run_once(cnt, inc, hi, k)
            steps, rem = divmod((value - preload) % FULL, inc)
            wrapped = final < preload
            if rem or steps > SWEEP + 8:
                self.problems.append(f"{label}, snapshot {k} cycles after enable: 0x{value:016x}"
                                     f" is not the preload 0x{preload:016x} plus a whole "
                                     f"number of increments")
            runs.append((k, steps, second, value))
            if ovf != int(wrapped):
                self.problems.append(f"{label}, run {k}: overflow flag {ovf}, final value "
                                     f"0x{final:016x} {'wrapped' if wrapped else 'did not wrap'}"
                                     f" past 2**64")
            if ovf:
                await self.cycle(ovf_clr_i=1 << cnt)
                await ReadOnly()
                if int(self.dut.ovf_o.value) >> cnt & 1:
                    self.problems.append(f"{label}: ovf_clr_i did not clear the flag")
        self.check_lag(label, [(k, steps, value) for k, steps, _, value in runs])
        if runs[0][2] is not None:
            self.check_lag(f"{label}, the second counter", [(k, second, second)
                                                              for k, _, second, _ in runs])

    def check_lag(self, label: str, runs):
        """``runs``: (k, counted cycles, value read); the counted cycles must be
        ``max(0, k - lag)`` with one lag over the sweep, and some run must have counted."""
        counted = [(k, n) for k, n, _ in runs if n > 0]
        if not counted:
            self.problems.append(f"{label}: no snapshot of the sweep counted anything")
            return
        lag = counted[0][0] - counted[0][1]
        for k, n, value in runs:
            if n != max(0, k - lag):
                self.problems.append(f"{label}, snapshot {k} cycles after enable: "
                                     f"0x{value:016x} is {n} counted cycles, against "
                                     f"{max(0, k - lag)} from the sweep's first count")

    async def body(self):
        counters = sorted({0, self.num_cnt // 2, self.num_cnt - 1})
        for cnt in counters:
            for inc in INCREMENTS:
                await self.sweep(cnt, inc, 0x0000_1234)
        await self.sweep(counters[-1 if len(counters) < 2 else 1], 7, 0xFFFF_FFFF)
        await self.sweep(0, 1, 0xFFFF_FFFF)

    async def run_phase(self):
        self.raise_objection()
        dut = self.dut
        for name in ("src_inc_i", "count_en_i", "clear_i", "snapshot_i", "sel_wr_i",
                     "sel_idx_i", "sel_src_i", "load_i", "load_idx_i", "load_hi_i",
                     "load_data_i", "rd_en_i", "rd_idx_i", "ovf_clr_i"):
            getattr(dut, name).value = 0
        cocotb.start_soon(Clock(dut.clk_i, PERIOD_PS, unit="ps").start())
        dut.rst_ni.value = 0
        await ClockCycles(dut.clk_i, 8)
        await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        finished, error = await run_with_watchdog(dut.clk_i, CYCLE_LIMIT, self.body)
        if error:
            self.problems.append(error)
        if not finished:
            self.problems.append(f"not finished in {CYCLE_LIMIT} cycles")
        self.drop_objection()

    def check_phase(self):
        if self.problems:
            raise AssertionError(f"{type(self).__name__}, {self.params}:\n"
                                 + "\n".join(str(p) for p in self.problems[:20]))

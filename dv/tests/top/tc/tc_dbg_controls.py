"""Counter control: enable, snapshot, freeze, clear, the select's reset of its counter, and
the overflow flags and interrupt cause (doc/registers.rst, PERF and IRQ_STATUS)."""

import pyuvm
from cocotb.triggers import RisingEdge

from amp_clocks import AmpClocks
from tc_dbg_base import AmpDbgTest, known_compress_input

IDLE_CYCLES = 2000
# Cycles a counter may count between the register write that starts it (clear, select) and
# the snapshot write that follows: two register accesses through the crossing.
ACCESS_BOUND = 400


@pyuvm.test()
class TcDbgControls(AmpDbgTest):
    """Counter 0 counts CYCLES, counter 1 CYCLES too, counter 2 DOORBELLS, counter 3 NONE.

    - Disabled counters hold: two snapshots IDLE_CYCLES apart read the same values.
    - Enabled: counter 0 moves by the core cycles between the two snapshot writes, within the
      window that the writes' issue and response cycles give.
    - A snapshot holds: PERF_CNT read again later, with no snapshot between, is unchanged.
    - Freeze: two snapshots IDLE_CYCLES apart under FREEZE read the same values, and a job run
      under FREEZE adds no doorbell; after FREEZE is cleared the counters move again.
    - Clear: after CLEAR the CYCLES counters read at most ACCESS_BOUND and DOORBELLS 0; with
      FREEZE set, CLEAR leaves exactly 0.
    - A PERF_SEL write sets its counter to 0 and leaves the other counters alone.
    - NONE counts nothing; a 64-bit count's upper half is 0 this early.

    Overflow (``overflow``): no counter can be made to wrap through the map (PERF_CNT is
    read-only and a PERF_SEL write sets the counter to 0; a 64-bit count of CYCLES wraps after
    2**64 cycles), so this part checks that no overflow is reported without a wrap: PERF_OVF
    reads 0 after traffic, writing 1s to PERF_OVF leaves it 0, IRQ_STATUS.CNT_OVF stays 0,
    and with CNT_OVF unmasked ``irq_o`` stays low."""

    async def read_cnts(self, count=4) -> list:
        return [await self.counter(n) for n in range(count)]

    async def body(self):
        self.errors = []
        await self.setup([0])
        await self.select(0, "CYCLES")
        await self.select(1, "CYCLES")
        await self.select(2, "DOORBELLS")
        await self.select(3, "NONE")
        await self.check_disabled()
        await self.check_enabled()
        await self.check_freeze()
        await self.check_clear()
        await self.check_select_resets()
        if self.params.get("overflow"):
            await self.check_no_overflow()
        self.finish()

    async def check_disabled(self):
        await self.perf_ctrl(enable=0, clear=1)
        first = await self.snapshot_counters(4)
        await self.env.clocks.cycles(IDLE_CYCLES)
        second = await self.snapshot_counters(4)
        self.expect_eq("disabled counters after CLEAR", first, [0, 0, 0, 0])
        self.expect_eq("disabled counters over idle cycles", second, first)

    async def timed_snapshot(self, **ctrl):
        issue = AmpClocks.cycle()
        await self.perf_ctrl(snapshot=1, **ctrl)
        return issue, AmpClocks.cycle()

    async def check_enabled(self):
        await self.perf_ctrl(enable=1)
        i1, d1 = await self.timed_snapshot(enable=1)
        c1 = await self.read_cnts()
        await self.env.clocks.cycles(IDLE_CYCLES)
        i2, d2 = await self.timed_snapshot(enable=1)
        c2 = await self.read_cnts()
        moved = c2[0] - c1[0]
        if not i2 - d1 <= moved <= d2 - i1:
            self.fail(f"CYCLES moved {moved} between snapshots written at cycles {i1}..{d1} "
                      f"and {i2}..{d2}")
        if c1[3] or c2[3]:
            self.fail(f"NONE counted {c1[3]}, {c2[3]}")
        if c2[0] >> 32 or c2[1] >> 32:
            self.fail(f"CYCLES upper half non-zero shortly after a clear: {c2[0]:#x}")
        await self.env.clocks.cycles(IDLE_CYCLES)
        again = await self.read_cnts()
        self.expect_eq("PERF_CNT without a new snapshot", again, c2)

    async def check_freeze(self):
        await self.perf_ctrl(enable=1, freeze=1)
        first = await self.snapshot_counters(4, enable=1, freeze=1)
        job = self.compress_job("under_freeze", 0, known_compress_input(self.env.cfg)[:512],
                                huff="fixed", level="fast")
        await self.run_jobs([job])
        await self.env.clocks.cycles(IDLE_CYCLES)
        second = await self.snapshot_counters(4, enable=1, freeze=1)
        self.expect_eq("frozen counters over a job and idle cycles", second, first)
        await self.perf_ctrl(enable=1)
        await self.env.clocks.cycles(IDLE_CYCLES)
        third = await self.snapshot_counters(4, enable=1)
        if not third[0] > first[0] + IDLE_CYCLES // 2:
            self.fail(f"CYCLES did not move after FREEZE was cleared: {first[0]} -> {third[0]}")
        self.expect_eq("DOORBELLS of a job run under FREEZE", third[2], first[2])

    async def check_clear(self):
        await self.perf_ctrl(enable=1, clear=1)
        after = await self.snapshot_counters(4, enable=1)
        if not (after[0] <= ACCESS_BOUND and after[1] <= ACCESS_BOUND):
            self.fail(f"CYCLES after CLEAR: {after[:2]}, over {ACCESS_BOUND}")
        self.expect_eq("DOORBELLS after CLEAR", after[2], 0)
        await self.perf_ctrl(enable=1, freeze=1, clear=1)
        frozen = await self.snapshot_counters(4, enable=1, freeze=1)
        self.expect_eq("counters after CLEAR under FREEZE", frozen, [0, 0, 0, 0])
        await self.perf_ctrl(enable=1)

    async def check_select_resets(self):
        await self.env.clocks.cycles(IDLE_CYCLES)
        await self.select(1, "CYCLES")
        values = await self.snapshot_counters(4, enable=1)
        if values[1] > ACCESS_BOUND:
            self.fail(f"counter 1 after its PERF_SEL write: {values[1]}, over {ACCESS_BOUND}")
        if values[0] < IDLE_CYCLES:
            self.fail(f"counter 0 changed by the PERF_SEL write of counter 1: {values[0]}")

    async def check_no_overflow(self):
        regs = self.env.regs
        n_ovf = -(-self.env.cfg.num_perf_counters // 32)
        await regs.write("IRQ_MASK", regs.map.pack("IRQ_MASK", JOB_ERR=1, DESC_FAULT=1,
                                                   CNT_OVF=0, DB_OVF=1))
        job = self.compress_job("traffic", 0, known_compress_input(self.env.cfg)[:1024],
                                huff="fixed", level="fast")
        await self.run_jobs([job])
        for i in range(n_ovf):
            value = await regs.read("PERF_OVF", i)
            self.expect_eq(f"PERF_OVF[{i}] without a wrap", value, 0)
            await regs.write("PERF_OVF", 0xFFFFFFFF, i)
            self.expect_eq(f"PERF_OVF[{i}] after writing 1s", await regs.read("PERF_OVF", i), 0)
        status = await regs.read("IRQ_STATUS")
        self.expect_eq("IRQ_STATUS.CNT_OVF without a wrap",
                       regs.map.field("IRQ_STATUS", "CNT_OVF", status), 0)
        await RisingEdge(self.env.dut.clk_i)
        if int(self.env.dut.irq_o.value) and not status:
            self.fail("irq_o high with no IRQ_STATUS cause")
        await regs.write("IRQ_MASK", regs.map.pack("IRQ_MASK", JOB_ERR=1, DESC_FAULT=1,
                                                   CNT_OVF=1, DB_OVF=1))

"""Counter control: enable, snapshot, freeze, clear, the select's reset of its counter, and
the overflow flags and interrupt cause (doc/registers.rst, PERF and IRQ_STATUS)."""

import pyuvm
from cocotb.triggers import RisingEdge

from amp_clocks import AmpClocks
from amp_job import AmpJob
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

    Preload and overflow (``overflow``; a PERF_CNT write loads that half of the live
    counter and of its snapshot, doc/registers.rst): no overflow is reported without a wrap
    (PERF_OVF 0, writing 1s leaves it 0, IRQ_STATUS.CNT_OVF 0, ``irq_o`` low with CNT_OVF
    unmasked); PERF_CNT reads a preload back before any snapshot; a CYCLES count preloaded
    below a 32-bit boundary carries into the upper half; a DOORBELLS count preloaded to
    2**64 - 1 wraps to 0 at one doorbell and sets its PERF_OVF bit (a counter in each PERF_OVF
    word the configuration has), which raises IRQ_STATUS.CNT_OVF and, unmasked, ``irq_o``;
    IRQ_STATUS.CNT_OVF written 1 while PERF_OVF is set stays set; PERF_OVF cleared, then
    CNT_OVF, and ``irq_o`` falls. A CYCLES count preloaded 1,000 below the wrap wraps too."""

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
            await self.check_overflow()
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

    async def irq_level(self) -> int:
        await RisingEdge(self.env.dut.clk_i)
        return int(self.env.dut.irq_o.value)

    async def set_mask(self, cnt_ovf: int):
        regs = self.env.regs
        await regs.write("IRQ_MASK", regs.map.pack("IRQ_MASK", JOB_ERR=1, DESC_FAULT=1,
                                                   CNT_OVF=cnt_ovf, DB_OVF=1))

    async def cnt_ovf(self) -> int:
        regs = self.env.regs
        return regs.map.field("IRQ_STATUS", "CNT_OVF", await regs.read("IRQ_STATUS"))

    async def preload(self, n: int, value: int):
        regs = self.env.regs
        await regs.write("PERF.PERF_CNT[n].LO", value & 0xFFFFFFFF, n)
        await regs.write("PERF.PERF_CNT[n].HI", value >> 32, n)

    async def nop(self, name: str):
        await self.run_jobs([AmpJob(name, op="nop", queue=0)])

    async def check_overflow(self):
        regs = self.env.regs
        cfg = self.env.cfg
        n_ovf = -(-cfg.num_perf_counters // 32)
        await self.set_mask(0)
        job = self.compress_job("traffic", 0, known_compress_input(cfg)[:1024], huff="fixed",
                                level="fast")
        await self.run_jobs([job])
        for i in range(n_ovf):
            self.expect_eq(f"PERF_OVF[{i}] without a wrap", await regs.read("PERF_OVF[n]", i), 0)
            await regs.write("PERF_OVF[n]", 0xFFFFFFFF, i)
            self.expect_eq(f"PERF_OVF[{i}] after writing 1s", await regs.read("PERF_OVF[n]", i), 0)
        self.expect_eq("IRQ_STATUS.CNT_OVF without a wrap", await self.cnt_ovf(), 0)
        self.expect_eq("irq_o without a cause", await self.irq_level(), 0)
        # Doorbell counters, one in each PERF_OVF word, preloaded to the last value.
        wraps = [2] + ([cfg.num_perf_counters - 8] if n_ovf > 1 else [])
        await self.perf_ctrl(enable=0)
        for n in wraps:
            await self.select(n, "DOORBELLS")
        await self.select(0, "CYCLES")
        # The counters this part uses, read by index (the others are not read).
        used = [0] + wraps
        before = await self.snapshot_counters(cfg.num_perf_counters, read=used)
        for n in wraps:
            await self.preload(n, (1 << 64) - 1)
        await self.preload(0, 5 << 32 | 0xFFFFFF00)
        # A preload also loads the snapshot: PERF_CNT reads it back before any snapshot.
        want = {n: (1 << 64) - 1 for n in wraps}
        want[0] = 5 << 32 | 0xFFFFFF00
        self.expect_eq("PERF_CNT after preloads, no snapshot",
                       {n: hex(await self.counter(n)) for n in used},
                       {n: hex(v) for n, v in want.items()})
        if before == want:
            self.fail("counters read the preload values before the preload")
        loaded = await self.snapshot_counters(cfg.num_perf_counters, read=used)
        for n in wraps:
            self.expect_eq(f"counter {n} after a preload of 2**64-1", loaded[n], (1 << 64) - 1)
        self.expect_eq("CYCLES preloaded while disabled", loaded[0], 5 << 32 | 0xFFFFFF00)
        await self.perf_ctrl(enable=1)
        await self.env.clocks.cycles(1000)
        self.expect_eq("PERF_OVF[0] before the doorbell", await regs.read("PERF_OVF[n]", 0), 0)
        await self.nop("wrap_doorbell")
        await self.env.clocks.cycles(100)
        after = await self.snapshot_counters(cfg.num_perf_counters, enable=1, read=used)
        for n in wraps:
            self.expect_eq(f"counter {n} after one doorbell from 2**64-1", after[n], 0)
        if after[0] >> 32 != 6:
            self.fail(f"CYCLES preloaded at 0x5_FFFFFF00 did not carry: {after[0]:#x}")
        ovf = [await regs.read("PERF_OVF[n]", i) for i in range(n_ovf)]
        want = [0] * n_ovf
        for n in wraps:
            want[n // 32] |= 1 << (n % 32)
        self.expect_eq("PERF_OVF after the wraps", [hex(v) for v in ovf], [hex(v) for v in want])
        self.expect_eq("IRQ_STATUS.CNT_OVF after a wrap", await self.cnt_ovf(), 1)
        self.expect_eq("irq_o with CNT_OVF unmasked", await self.irq_level(), 1)
        await self.set_mask(1)
        self.expect_eq("irq_o with CNT_OVF masked", await self.irq_level(), 0)
        await self.set_mask(0)
        await regs.write("IRQ_STATUS", regs.map.pack("IRQ_STATUS", CNT_OVF=1))
        self.expect_eq("CNT_OVF cleared while PERF_OVF is set", await self.cnt_ovf(), 1)
        for i in range(n_ovf):
            await regs.write("PERF_OVF[n]", want[i], i)
            self.expect_eq(f"PERF_OVF[{i}] after W1C", await regs.read("PERF_OVF[n]", i), 0)
        await regs.write("IRQ_STATUS", regs.map.pack("IRQ_STATUS", CNT_OVF=1))
        self.expect_eq("CNT_OVF after PERF_OVF and CNT_OVF cleared", await self.cnt_ovf(), 0)
        self.expect_eq("irq_o after the clears", await self.irq_level(), 0)
        # CYCLES preloaded 1,000 below the wrap.
        await self.perf_ctrl(enable=0)
        await self.preload(0, (1 << 64) - 1000)
        await self.perf_ctrl(enable=1)
        await self.env.clocks.cycles(3000)
        wrapped = await self.snapshot_counters(1, enable=1)
        if not 0 < wrapped[0] < 3000:
            self.fail(f"CYCLES preloaded 1000 below the wrap reads {wrapped[0]:#x} 3000 cycles "
                      f"later")
        self.expect_eq("PERF_OVF[0] bit 0 after the CYCLES wrap",
                       (await regs.read("PERF_OVF[n]", 0)) & 1, 1)
        await regs.write("PERF_OVF[n]", 1, 0)
        await regs.write("IRQ_STATUS", regs.map.pack("IRQ_STATUS", CNT_OVF=1))
        await self.set_mask(1)

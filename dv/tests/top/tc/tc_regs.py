"""Register reset values and access types against the register dictionary (ampregs.py)."""

import pyuvm

from amp_base_test import AmpBaseTest
from amp_clocks import AmpClocks

RESP_OKAY = 0
RESP_SLVERR = 2
# Registers whose write has a side effect beyond the register: tested by the job tests, and
# the counter preload (a write loads the live counter, a read returns the snapshot) by the
# debug unit's tests.
SIDE_EFFECT = {"QM.QUEUE[n].QTAIL", "PERF.PERF_CNT[n].LO", "PERF.PERF_CNT[n].HI"}
# Free-running or latched values: not compared with a reset value (the on-chip trace RAM is
# not reset; its entries are read by the debug unit's tests).
LIVE = {"GLOBAL.CYCLE_LO", "GLOBAL.CYCLE_HI", "TRACE.TRACE_RD_DATA_LO",
        "TRACE.TRACE_RD_DATA_HI"}
# Registers that answer SLVERR with data 0 while the block is not halted.
HALTED_ONLY = {"DBG.DBG_WIN_DATA"}
# Absent instances that must answer SLVERR (doc/registers.rst: counters the configuration
# does not have); other absent instances may read 0 while their unit is not built.
ABSENT_SLVERR = ("PERF.PERF_SEL", "PERF.PERF_CNT")
UNMAPPED = (0x002C, 0x0030, 0x00FC, 0x0300, 0x0FFC, 0x1030, 0x103C, 0x4000, 0x8000, 0xFFFC)


# Queue and counter instances whose access types are exercised (all are read after reset).
ACCESS_SAMPLE = (0, 1, 2, 3, 4, 7, 31, 47, 63)
# Instances absent in a configuration: a sample is read, each must answer as absent.
ABSENT_SAMPLE = (4, 5, 8, 17, 47, 63)


def _log2(n: int) -> int:
    return n.bit_length() - 1


@pyuvm.test()
class TcRegs(AmpBaseTest):
    """Reads every register instance of one region after reset and compares it with the reset
    value of ampregs.py (CAPS0 and CAPS1 from the configuration; QSTATUS.IDLE is 1 with an empty
    ring, doc/units/queue_manager.rst); then writes each RW field with two patterns and reads it
    back, writes RO registers and checks they do not change, checks that W1P fields read 0 and
    that unmapped addresses answer SLVERR with data 0. Instances that the configuration lacks
    must answer SLVERR, or read 0 while their unit is not built (doc/registers.rst); absent
    counters answer SLVERR. DBG_WIN_DATA answers SLVERR with data 0 while not halted, and a
    write to it is answered OKAY (a read-only register)."""

    max_cycles = 3_000_000
    enable_dispatch = False

    def expected_reset(self, path: str, index) -> int:
        cfg = self.env.cfg
        if path == "GLOBAL.CAPS0":
            return (cfg.num_cmp_lanes | cfg.num_inf_lanes << 4 | cfg.lane_bytes << 8
                    | cfg.num_queues << 16 | (cfg.axi_data_w // 8) << 24)
        if path == "GLOBAL.CAPS1":
            return (_log2(cfg.hash_entries) | _log2(cfg.hash_banks) << 4
                    | _log2(cfg.window_bytes) << 8 | cfg.num_perf_counters << 16
                    | _log2(cfg.trace_entries) << 24)
        reset = self.env.regs.map.regs[path]["reset"]
        if path == "QM.QUEUE[n].QSTATUS":
            reset |= 1 << 1
        return reset

    def present(self, path: str, index) -> bool:
        cfg = self.env.cfg
        if not index:
            return True
        i = index[0]
        if path.startswith("QM."):
            return i < cfg.num_queues
        if path.startswith("CMP."):
            return i < cfg.num_cmp_lanes
        if path.startswith("INF."):
            return i < cfg.num_inf_lanes
        if path.startswith("PERF.PERF_SEL") or path.startswith("PERF.PERF_CNT"):
            return i < cfg.num_perf_counters
        if path.startswith("PERF.PERF_OVF"):
            return i * 32 < cfg.num_perf_counters
        return True

    def sampled(self, path, index) -> bool:
        return self.present(path, index) or index[0] in ABSENT_SAMPLE

    def fail(self, text):
        self.errors.append(text)
        self.logger.error(text)

    async def body(self):
        self.errors = []
        regs = self.env.regs
        region = self.params.get("region", None)
        insts = [(p, i, a) for p, i, a in regs.map.instances()
                 if region is None or p.split(".")[0] == region]
        if not insts:
            raise AssertionError(f"no registers in region {region}")
        for path, index, addr in insts:
            if self.sampled(path, index):
                await self.check_reset(path, index, addr)
        for path, index, addr in insts:
            if self.sampled(path, index) and (not index or index[0] in ACCESS_SAMPLE):
                await self.check_access(path, index, addr)
        if region in (None, "GLOBAL"):
            await self.check_unmapped()
            await self.check_cycle()
        if region in (None, "QM"):
            await self.check_abort_w1c()
        if self.errors:
            raise AssertionError(f"{len(self.errors)} register errors, first: {self.errors[0]}")

    async def check_reset(self, path, index, addr):
        value, resp = await self.env.regs.read_addr(addr)
        name = f"{path}{list(index)} @0x{addr:04x}"
        if not self.present(path, index):
            if path.startswith(ABSENT_SLVERR) and resp != RESP_SLVERR:
                self.fail(f"{name}: absent counter answered {resp} (data {value:#x}), want "
                          f"SLVERR")
            elif not (resp == RESP_SLVERR or (resp == RESP_OKAY and value == 0)):
                self.fail(f"{name}: absent in this configuration, read {value:#x} resp {resp}")
            elif resp == RESP_SLVERR and value != 0:
                self.fail(f"{name}: SLVERR read returned {value:#x}, not 0")
            return
        if path in HALTED_ONLY:
            if resp != RESP_SLVERR or value != 0:
                self.fail(f"{name}: read while not halted answered {resp} data {value:#x}, "
                          f"want SLVERR and 0")
            return
        if resp != RESP_OKAY:
            self.fail(f"{name}: read answered {resp}")
            return
        if path in LIVE:
            return
        want = self.expected_reset(path, index)
        if value != want:
            self.fail(f"{name}: reset value {value:#010x}, ampregs {want:#010x}")

    async def check_access(self, path, index, addr):
        if path in SIDE_EFFECT or path in LIVE or not self.present(path, index):
            return
        regs = self.env.regs
        if path in HALTED_ONLY:
            resp = await regs.write_addr(addr, 0xFFFFFFFF)
            if resp != RESP_OKAY:
                self.fail(f"{path} @0x{addr:04x}: write answered {resp}, want OKAY")
            return
        reg = regs.map.regs[path]
        name = f"{path}{list(index)} @0x{addr:04x}"
        rw_mask = 0
        w1p_mask = 0
        w1c_mask = 0
        for f in reg["fields"].values():
            mask = ((1 << f["width"]) - 1) << f["lsb"]
            if f["access"] == "RW":
                rw_mask |= mask
            elif f["access"] == "W1P":
                w1p_mask |= mask
            elif f["access"] == "W1C":
                w1c_mask |= mask
        before, _ = await regs.read_addr(addr)
        if rw_mask:
            for pattern in (0x5A5A5A5A, 0xA5A5A5A5):
                value = pattern & rw_mask
                if path == "QM.QUEUE[n].RING_SIZE" and value == 0:
                    continue
                if path == "GLOBAL.IRQ_MASK":
                    value = pattern & rw_mask
                resp = await regs.write_addr(addr, value)
                got, rresp = await regs.read_addr(addr)
                want = (before & ~rw_mask) | value
                if resp or rresp or got != want:
                    self.fail(f"{name}: wrote {value:#x}, read {got:#x} (want {want:#x}), "
                              f"resp {resp}/{rresp}")
            await regs.write_addr(addr, before & rw_mask)
        elif not w1c_mask and not w1p_mask:
            resp = await regs.write_addr(addr, ~before & 0xFFFFFFFF)
            got, rresp = await regs.read_addr(addr)
            if resp or rresp or got != before:
                self.fail(f"{name}: RO register changed by a write: {before:#x} -> {got:#x} "
                          f"(resp {resp}/{rresp})")
        if w1p_mask and path != "QM.QUEUE[n].QCTRL":
            resp = await regs.write_addr(addr, (before & rw_mask) | w1p_mask)
            got, _ = await regs.read_addr(addr)
            if resp or got & w1p_mask:
                self.fail(f"{name}: W1P bits read {got & w1p_mask:#x} after a write of 1")
            await regs.write_addr(addr, before & rw_mask)
        if w1c_mask and not rw_mask:
            resp = await regs.write_addr(addr, w1c_mask)
            got, _ = await regs.read_addr(addr)
            if resp or got != before:
                self.fail(f"{name}: writing 1 to clear changed {before:#x} to {got:#x}")

    async def check_unmapped(self):
        regs = self.env.regs
        for addr in UNMAPPED:
            value, resp = await regs.read_addr(addr)
            if resp != RESP_SLVERR or value != 0:
                self.fail(f"unmapped 0x{addr:04x}: read {value:#x} resp {resp}, want SLVERR, 0")
            wresp = await regs.write_addr(addr, 0xFFFFFFFF)
            if wresp != RESP_SLVERR:
                self.fail(f"unmapped 0x{addr:04x}: write answered {wresp}, want SLVERR")

    async def check_cycle(self):
        regs = self.env.regs
        lo1 = await regs.read("CYCLE_LO")
        hi1 = await regs.read("CYCLE_HI")
        c1 = AmpClocks.cycle()
        await self.env.clocks.cycles(1000)
        lo2 = await regs.read("CYCLE_LO")
        c2 = AmpClocks.cycle()
        if hi1 != 0:
            self.fail(f"CYCLE_HI {hi1} shortly after reset")
        if not c2 - c1 - 100 <= (lo2 - lo1) & 0xFFFFFFFF <= c2 - c1 + 100:
            self.fail(f"CYCLE_LO moved {lo2 - lo1} in {c2 - c1} core cycles")

    async def check_abort_w1c(self):
        """QCTRL.ABORT is W1P; an abort of an idle queue ends with QSTATUS.ABORTED (W1C)."""
        regs = self.env.regs
        await regs.write("QCTRL", regs.map.pack("QCTRL", ENABLE=1, ABORT=1), 0)
        qctrl = await regs.read("QCTRL", 0)
        if regs.map.field("QCTRL", "ABORT", qctrl):
            self.fail(f"QCTRL.ABORT reads 1 after the write ({qctrl:#x})")
        status = 0
        for _ in range(20):
            status = await regs.read("QSTATUS", 0)
            if regs.map.field("QSTATUS", "ABORTED", status):
                break
        if not regs.map.field("QSTATUS", "ABORTED", status):
            self.fail(f"QSTATUS.ABORTED not set after an abort of idle queue 0 ({status:#x})")
        await regs.write("QSTATUS", regs.map.pack("QSTATUS", ABORTED=1), 0)
        status = await regs.read("QSTATUS", 0)
        if regs.map.field("QSTATUS", "ABORTED", status):
            self.fail(f"QSTATUS.ABORTED still set after writing 1 ({status:#x})")
        await regs.write("QCTRL", 0, 0)

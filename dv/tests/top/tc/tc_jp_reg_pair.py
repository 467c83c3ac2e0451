"""A register write and a register read issued in the same cycle: served in turn, each with
its own answer."""

import random

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from amp_base_test import AmpBaseTest

RESP_OKAY = 0
TRIALS = 24


def _bit(sig) -> int:
    value = sig.value
    return int(value) if value.is_resolvable else 0


@pyuvm.test()
class TcJpRegPair(AmpBaseTest):
    """doc/registers.rst (*Clock-domain crossing and ordering*): the AXI4-Lite subordinate
    takes AW and W and AR into one holding register each; a read and a write that wait
    together are served in turn, and each access takes effect exactly once.

    Each trial starts a write of MSI_DATA of a queue with a fresh value and, in the same
    register cycle, a read of ID, VERSION, MSI_DATA of the other queue (its last written value)
    or MSI_DATA of the written queue itself (the value before or after the write, whichever
    was served first). Both must be answered OKAY with those values; then MSI_DATA of both
    queues must read their last written values. A bus monitor counts the register cycles in
    which a write and a read were both taken and not yet answered; the test fails if there was
    none (the stimulus missed the case it is for)."""

    max_cycles = 400_000

    def build_phase(self):
        super().build_phase()
        self.aw_open = 0
        self.ar_open = 0
        self.both_open = 0

    async def bus_monitor(self):
        dut = self.env.dut
        edge = RisingEdge(dut.reg_clk_i)
        while True:
            await edge
            if _bit(dut.s_axil_awvalid) and _bit(dut.s_axil_awready):
                self.aw_open += 1
            if _bit(dut.s_axil_arvalid) and _bit(dut.s_axil_arready):
                self.ar_open += 1
            if _bit(dut.s_axil_bvalid) and _bit(dut.s_axil_bready):
                self.aw_open -= 1
            if _bit(dut.s_axil_rvalid) and _bit(dut.s_axil_rready):
                self.ar_open -= 1
            if self.aw_open > 0 and self.ar_open > 0:
                self.both_open += 1

    def reset_value(self, name):
        return self.env.regs.map.reg(name)["reset"]

    async def body(self):
        rng = random.Random(self.params.seed)
        regs = self.env.regs
        m = regs.map
        master = regs.master
        dut = self.env.dut
        cocotb.start_soon(self.bus_monitor())
        qa, qb = self.queues(2)
        last = {qa: 0, qb: 0}
        for q in (qa, qb):
            last[q] = 0x11000000 | q
            await regs.write("MSI_DATA", last[q], q)
        for n in range(TRIALS):
            wq = (qa, qb)[n % 2]
            other = qb if wq == qa else qa
            value = 0x5A000000 | (n << 8) | wq
            kind = ("ID", "VERSION", "other", "same")[(n // 2) % 4]
            if kind == "other":
                raddr, allowed = m.addr("MSI_DATA", other), {last[other]}
            elif kind == "same":
                raddr, allowed = m.addr("MSI_DATA", wq), {last[wq], value}
            else:
                raddr, allowed = m.addr(kind), {self.reset_value(kind)}
            await RisingEdge(dut.reg_clk_i)
            wr = cocotb.start_soon(master.write(m.addr("MSI_DATA", wq),
                                                value.to_bytes(4, "little")))
            rd = cocotb.start_soon(master.read(raddr, 4))
            wrsp = await wr
            rrsp = await rd
            if int(wrsp.resp) != RESP_OKAY:
                raise AssertionError(f"trial {n}: write of MSI_DATA[{wq}] answered "
                                     f"{int(wrsp.resp)}")
            data = int.from_bytes(rrsp.data, "little")
            if int(rrsp.resp) != RESP_OKAY or data not in allowed:
                raise AssertionError(f"trial {n}: read of {kind} beside the write answered "
                                     f"{int(rrsp.resp)} with {data:#x}, want OKAY and one of "
                                     f"{sorted(hex(a) for a in allowed)}")
            last[wq] = value
            for q in (qa, qb):
                got = await regs.read("MSI_DATA", q)
                if got != last[q]:
                    raise AssertionError(f"trial {n}: MSI_DATA[{q}] reads {got:#x}, want "
                                         f"{last[q]:#x}")
            await self.env.clocks.cycles(rng.randrange(0, 20))
            self.env.watchdog.kick()
        if self.both_open == 0:
            raise AssertionError("no register cycle had a write and a read both outstanding")
        self.logger.info(f"{TRIALS} write and read pairs; {self.both_open} register cycles "
                         f"with both outstanding")

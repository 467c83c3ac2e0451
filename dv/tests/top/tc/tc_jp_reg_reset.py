"""Reset of either clock domain during register accesses: no replay, no mismatched answer."""

import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from amp_base_test import AmpBaseTest
from amp_clocks import AmpClocks

RESP_OKAY = 0
RESP_SLVERR = 2
TRIALS = 8  # per domain


def _bit(sig) -> int:
    value = sig.value
    return int(value) if value.is_resolvable else 0


@pyuvm.test()
class TcJpRegReset(AmpBaseTest):
    """doc/registers.rst (*Resets*) and doc/integration.rst (*Resets*): ``rst_ni`` and
    ``reg_rst_ni`` may each be asserted alone; an access in flight is answered with its own
    response or SLVERR and is performed at most once, never after the reset.

    Each trial starts one access (a write of MSI_DATA of a queue with a fresh value, a read of
    ID, VERSION or RING_SIZE, or a write-1-to-clear of IRQ_STATUS.DB_OVF), waits until the
    subordinate has taken its address (the access is in flight), waits 0 to 8 register
    cycles and holds one domain's reset for 10 register cycles.

    Core reset: the answer must be the access's own (OKAY, a read with the register's value)
    or SLVERR (read data 0); afterwards MSI_DATA reads 0 (the reset cleared it and the write
    was not performed after the reset). The outcomes are counted and printed.
    Register reset: the transfer is abandoned; then MSI_DATA is written with a new value and
    must read it back at once and 500 cycles later (no late replay of the abandoned write);
    a DB_OVF set after the reset stays set (the abandoned write-1-to-clear is not applied to
    it). After every trial ID, VERSION and RING_SIZE of the queue read their own values."""

    max_cycles = 1_000_000

    def build_phase(self):
        super().build_phase()
        self.addr_taken = 0
        self.resp_done = 0

    async def bus_monitor(self):
        dut = self.env.dut
        edge = RisingEdge(dut.reg_clk_i)
        while True:
            await edge
            if (_bit(dut.s_axil_awvalid) and _bit(dut.s_axil_awready)) \
                    or (_bit(dut.s_axil_arvalid) and _bit(dut.s_axil_arready)):
                self.addr_taken += 1
            if (_bit(dut.s_axil_bvalid) and _bit(dut.s_axil_bready)) \
                    or (_bit(dut.s_axil_rvalid) and _bit(dut.s_axil_rready)):
                self.resp_done += 1

    def reset_value(self, name):
        return self.env.regs.map.reg(name)["reset"]

    async def own_values(self, q, ring_size, when):
        regs = self.env.regs
        for name, index, want in (("ID", (), self.reset_value("ID")),
                                  ("RING_SIZE", (q,), ring_size),
                                  ("VERSION", (), self.reset_value("VERSION"))):
            value, resp = await regs.read_addr(regs.map.addr(name, *index))
            if resp != RESP_OKAY or value != want:
                raise AssertionError(f"{when}: {name} answered {resp} with {value:#x}, want "
                                     f"OKAY {want:#x}")

    async def overflow(self, q):
        """A doorbell with index bits above the ring size: ignored, DB_OVF set."""
        await self.env.regs.write("QTAIL", 0x4000, q)

    async def trial(self, domain, kind, n, q):
        env = self.env
        regs = env.regs
        m = regs.map
        dut = env.dut
        master = regs.master
        value = 0x5A000000 | (n << 8) | (1 if domain == "core" else 2)
        ring_size = 1
        if domain == "reg":
            ring_size = 2 + n % 3
            await regs.write("RING_SIZE", ring_size, q)
        if kind == "w1c":
            await self.overflow(q)
            status = await regs.read("IRQ_STATUS")
            if not m.field("IRQ_STATUS", "DB_OVF", status):
                raise AssertionError(f"IRQ_STATUS {status:#x}: the overflow doorbell did not "
                                     f"set DB_OVF")
        taken = self.addr_taken
        answered = self.resp_done
        if kind == "write":
            op = cocotb.start_soon(master.write(m.addr("MSI_DATA", q),
                                                value.to_bytes(4, "little")))
        elif kind == "w1c":
            op = cocotb.start_soon(master.write(m.addr("IRQ_STATUS"),
                                                m.pack("IRQ_STATUS", DB_OVF=1)
                                                .to_bytes(4, "little")))
        else:
            name = ("ID", "VERSION", "RING_SIZE")[n % 3]
            index = (q,) if name == "RING_SIZE" else ()
            want = ring_size if name == "RING_SIZE" else self.reset_value(name)
            op = cocotb.start_soon(master.read(m.addr(name, *index), 4))
        while self.addr_taken == taken:
            await RisingEdge(dut.reg_clk_i)
        await ClockCycles(dut.reg_clk_i, self.rng.randrange(0, 9))
        early = self.resp_done > answered
        pin = dut.rst_ni if domain == "core" else dut.reg_rst_ni
        pin.value = 0
        asserted = AmpClocks.cycle()
        await ClockCycles(dut.reg_clk_i, 10)
        pin.value = 1
        await ClockCycles(dut.clk_i, 16)
        for _ in range(400):
            if op.done():
                break
            await ClockCycles(dut.clk_i, 10)
        rsp = op.result() if op.done() else None
        if domain == "core":
            if rsp is None:
                raise AssertionError(f"core reset, {kind}: no answer to the access in flight "
                                     f"within 4000 cycles")
            resp = int(rsp.resp)
            data = int.from_bytes(rsp.data, "little") if kind == "read" else None
            # Its own answer (OKAY, with the register's value for a read: the access was
            # performed before the reset) or SLVERR with read data 0.
            ok = (resp == RESP_OKAY and (kind != "read" or data == want)) \
                or (resp == RESP_SLVERR and (kind != "read" or data == 0))
            if not ok:
                raise AssertionError(f"core reset at {asserted}, {kind} in flight (answered "
                                     f"before the reset: {early}): response {resp}, data "
                                     f"{data}")
            self.outcomes[(domain, kind, resp)] = self.outcomes.get((domain, kind, resp), 0) + 1
            await regs.write("CTRL", 1)
            got = await regs.read("MSI_DATA", q)
            if got != 0:
                raise AssertionError(f"core reset, {kind}: MSI_DATA[{q}] reads {got:#x} after "
                                     f"the reset, want 0 (reset value; no replay)")
        else:
            key = (domain, kind, None if rsp is None else int(rsp.resp))
            self.outcomes[key] = self.outcomes.get(key, 0) + 1
            if rsp is not None and int(rsp.resp) not in (RESP_OKAY, RESP_SLVERR):
                raise AssertionError(f"register reset, {kind}: response {int(rsp.resp)}")
            if rsp is not None and kind == "read" and int(rsp.resp) == RESP_OKAY \
                    and int.from_bytes(rsp.data, "little") != want:
                raise AssertionError(f"register reset, read answered OKAY with "
                                     f"{rsp.data.hex()}, want {want:#x}")
            if kind == "w1c":
                await regs.write("IRQ_STATUS", m.pack("IRQ_STATUS", DB_OVF=1))
                await self.overflow(q)
            fresh = value ^ 0x00FF0000
            await regs.write("MSI_DATA", fresh, q)
            for wait in (0, 500):
                await env.clocks.cycles(wait)
                got = await regs.read("MSI_DATA", q)
                if got != fresh:
                    raise AssertionError(f"register reset, {kind}: MSI_DATA[{q}] reads "
                                         f"{got:#x} {wait} cycles after writing {fresh:#x}: "
                                         f"the abandoned access was performed late")
                if kind == "w1c":
                    status = await regs.read("IRQ_STATUS")
                    if not m.field("IRQ_STATUS", "DB_OVF", status):
                        raise AssertionError(f"register reset: IRQ_STATUS {status:#x}, DB_OVF "
                                             f"set after the reset was cleared by the "
                                             f"abandoned write-1-to-clear")
            await regs.write("IRQ_STATUS", m.pack("IRQ_STATUS", DB_OVF=1))
        await self.own_values(q, ring_size, f"{domain} reset, {kind}, trial {n}")
        self.log_lines.append(f"{domain} {kind}: answered before reset {early}, "
                              f"response {None if rsp is None else int(rsp.resp)}")

    async def body(self):
        self.rng = random.Random(self.params.seed)
        self.log_lines = []
        self.outcomes = {}
        cocotb.start_soon(self.bus_monitor())
        q = self.queues(2)[-1]
        n = 0
        for domain in ("core", "reg"):
            kinds = ("write", "read") if domain == "core" else ("write", "read", "w1c")
            for i in range(TRIALS):
                await self.trial(domain, kinds[i % len(kinds)], n, q)
                n += 1
                self.env.watchdog.kick()
        for line in self.log_lines:
            self.logger.info(line)
        self.logger.info(f"outcomes (domain, access, response): {self.outcomes}")

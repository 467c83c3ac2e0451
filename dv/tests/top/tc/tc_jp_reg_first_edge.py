"""Register accesses raised at the first register-clock edges after each kind of reset: each
is answered with its own response."""

import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from amp_axil_raw import ORDERS, AmpAxilRaw
from amp_base_test import AmpBaseTest

RESP_OKAY = 0
RESP_SLVERR = 2
RESET_REG_CYCLES = 10
# VALID driven just after the first register edge at which the released reset reads high,
# and 1 to 3 edges later (the internal reset stages release 2 + 1 edges after the pin).
DELAYS = (0, 1, 2, 3)
RESETS = ("both", "reg", "core")
ACCESSES = ("read",) + tuple(f"write_{order}" for order in ORDERS)


@pyuvm.test()
class TcJpRegFirstEdge(AmpBaseTest):
    """AMBA AXI4 and AXI4-Lite, "Reset": a manager may drive ARVALID, AWVALID or WVALID high
    from the first rising edge of the clock after ARESETn is high, and every transfer whose
    address (and data) handshake completes gets its response. doc/integration.rst (*Power-on
    sequence*: ID, VERSION, CAPS0 and CAPS1 are read with no wait after the release; *Resets*:
    either reset may be asserted alone) and doc/registers.rst (*Resets*: an access handed to
    the crossing while the core domain is in reset is answered SLVERR and not performed).

    Each trial resets both domains together, the register domain alone (``rst_ni`` high) or
    the core domain alone (``reg_rst_ni`` high) for RESET_REG_CYCLES register cycles, releases
    the pin just after a register edge, and drives one access from the register edge after
    the first one that samples the pin high, or DELAYS edges later: a read of ID, or a write of
    a fresh value to MSI_DATA of a queue with AW and W together, AW two edges before W, or W
    two edges before AW, VALID held until its handshake. The access must be answered with
    exactly one response within 64 register cycles, after its handshakes: after a reset of
    both domains or of the register domain OKAY (ID's reset value from the register map for
    the read); after a core reset alone OKAY or SLVERR (read data 0). A read of MSI_DATA
    then must answer OKAY with the value written (a write answered OKAY), else with the value
    it held before (0 after a core-domain reset, which clears it). Every trial runs; the test
    fails with the list of trials that missed."""

    max_cycles = 400_000

    async def pulse(self, kind: str):
        """Assert the reset(s) of ``kind``; release just after a register edge; return just
        after the first register edge at which the pin reads high."""
        dut = self.env.dut
        pins = {"both": (dut.rst_ni, dut.reg_rst_ni), "reg": (dut.reg_rst_ni,),
                "core": (dut.rst_ni,)}[kind]
        await RisingEdge(dut.reg_clk_i)
        for pin in pins:
            pin.value = 0
        await ClockCycles(dut.reg_clk_i, RESET_REG_CYCLES)
        for pin in pins:
            pin.value = 1
        await RisingEdge(dut.reg_clk_i)

    async def trial(self, kind: str, access: str, delay: int, n: int):
        dut = self.env.dut
        m = self.env.regs.map
        msi_addr = m.addr("MSI_DATA", self.q)
        value = 0x3C000000 | (n << 8) | RESETS.index(kind)
        await self.pulse(kind)
        if kind in ("both", "core"):
            self.msi = 0
        if delay:
            await ClockCycles(dut.reg_clk_i, delay)
        what = f"{kind} reset, {access}, VALID {delay} edges after the first"
        if access == "read":
            got = await self.raw.read(m.addr("ID"))
        else:
            got = await self.raw.write(msi_addr, value, access[len("write_"):])
        self.log_lines.append(f"{what}: {got}")
        problems = self.judge(kind, access, got)
        if got["resp"] is not None:
            if access != "read" and got["resp"] == RESP_OKAY:
                self.msi = value
            await ClockCycles(dut.reg_clk_i, 2)
            check = await self.raw.read(msi_addr)
            if check["resp"] != RESP_OKAY or check["data"] != self.msi \
                    or check["responses"] != 1:
                problems.append(f"the next read of MSI_DATA[{self.q}] answered {check}, want "
                                f"one OKAY with {self.msi:#x}")
        for text in problems:
            self.misses.append(f"{what}: {text}")
        self.env.watchdog.kick()

    def judge(self, kind: str, access: str, got: dict) -> list:
        out = []
        handshakes = ("ar_edge",) if access == "read" else ("aw_edge", "w_edge")
        done = "r_edge" if access == "read" else "b_edge"
        if got["resp"] is None:
            taken = [h for h in handshakes if got[h] is not None]
            return [f"no response within 64 register cycles (handshakes completed: "
                    f"{taken or 'none'})"]
        if got["responses"] != 1:
            out.append(f"{got['responses']} responses")
        if any(got[h] is None or got[h] > got[done] for h in handshakes):
            out.append(f"response at edge {got[done]} before its handshakes {got}")
        allowed = (RESP_OKAY, RESP_SLVERR) if kind == "core" else (RESP_OKAY,)
        if got["resp"] not in allowed:
            out.append(f"response {got['resp']}, want one of {allowed}")
        if access == "read":
            want = self.id_value if got["resp"] == RESP_OKAY else 0
            if got["data"] != want:
                out.append(f"read data {got['data']:#x}, want {want:#x}")
        return out

    async def body(self):
        regs = self.env.regs
        self.id_value = regs.map.reg("ID")["reset"]
        self.q = self.queues(2)[-1]
        self.msi = 0x11223344
        await regs.write("MSI_DATA", self.msi, self.q)
        self.raw = AmpAxilRaw(self.env.dut, regs.master)
        self.log_lines = []
        self.misses = []
        self.raw.take()
        n = 0
        try:
            for kind in RESETS:
                for access in ACCESSES:
                    for delay in DELAYS:
                        await self.trial(kind, access, delay, n)
                        n += 1
            # A last reset of both domains leaves the port as after power-on, whatever the
            # trials left.
            await self.pulse("both")
        finally:
            self.raw.give()
        for line in self.log_lines:
            self.logger.info(line)
        await ClockCycles(self.env.dut.reg_clk_i, 4)
        ident = await regs.read("ID")
        if ident != self.id_value:
            raise AssertionError(f"ID reads {ident:#x} through the register agent after the "
                                 f"trials, want {self.id_value:#x}")
        if self.misses:
            raise AssertionError(f"{len(self.misses)} of {n} trials missed:\n"
                                 + "\n".join(self.misses))

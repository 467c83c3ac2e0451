"""Register agent: an AXI4-Lite manager (cocotbext-axi AxiLiteMaster) on reg_clk_i."""

import logging

from cocotbext.axi import AxiLiteBus, AxiLiteMaster
from pyuvm import ConfigDB, uvm_component

from amp_clocks import AmpClocks
from amp_regmap import AmpRegMap


class AmpRegAgent(uvm_component):
    """Reads and writes registers by name through the AXI4-Lite subordinate port.

    Every access returns ``(value, resp)``; ``read``/``write`` raise on a response other than
    OKAY unless ``allow_err`` is set. Accesses go one at a time (the port serves one at a time).
    """

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.watchdog = None
        self.map = AmpRegMap()
        bus = AxiLiteBus.from_prefix(self.dut, "s_axil")
        self.master = AxiLiteMaster(bus, self.dut.reg_clk_i, self.dut.reg_rst_ni,
                                    reset_active_level=False)
        for part in (self.master.write_if, self.master.read_if):
            part.log.setLevel(logging.WARNING)
        self.accesses = 0
        self.last_doorbell_done = None
        # Called with (address, value) after each whole-word write answered OKAY.
        self.write_listeners = []

    def _progress(self):
        self.accesses += 1
        if self.watchdog is not None:
            self.watchdog.kick()

    async def read_addr(self, addr: int):
        rsp = await self.master.read(addr, 4)
        self._progress()
        return int.from_bytes(rsp.data, "little"), int(rsp.resp)

    async def write_addr(self, addr: int, value: int, strb: int = 0xF):
        """Write the strobed bytes of ``value`` (contiguous strobes only)."""
        if strb == 0xF:
            rsp = await self.master.write(addr, int(value & 0xFFFFFFFF).to_bytes(4, "little"))
        else:
            lanes = [i for i in range(4) if (strb >> i) & 1]
            lo, hi = lanes[0], lanes[-1] + 1
            if len(lanes) != hi - lo:
                raise ValueError("non-contiguous strobes")
            data = int(value & 0xFFFFFFFF).to_bytes(4, "little")[lo:hi]
            rsp = await self.master.write(addr + lo, data)
        self._progress()
        if strb == 0xF and not int(rsp.resp):
            for listener in self.write_listeners:
                listener(addr, int(value) & 0xFFFFFFFF)
        return int(rsp.resp)

    async def read(self, name: str, *index, allow_err=False) -> int:
        value, resp = await self.read_addr(self.map.addr(name, *index))
        if resp and not allow_err:
            raise AssertionError(f"read of {name}{list(index)} answered {resp}")
        return value

    async def write(self, name: str, value: int, *index, allow_err=False) -> int:
        resp = await self.write_addr(self.map.addr(name, *index), value)
        if resp and not allow_err:
            raise AssertionError(f"write of {name}{list(index)} answered {resp}")
        return resp

    async def doorbell(self, queue: int, tail: int) -> int:
        """Write QTAIL[queue]; returns the core cycle at which the write was issued and keeps
        the cycle of its response in ``last_doorbell_done`` (the write has reached the queue
        manager by then)."""
        cycle = AmpClocks.cycle()
        await self.write("QTAIL", tail, queue)
        self.last_doorbell_done = AmpClocks.cycle()
        return cycle

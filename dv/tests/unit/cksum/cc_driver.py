"""Driver of the combine unit's request and result ports."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly
from pyuvm import ConfigDB, uvm_driver


class CcDriver(uvm_driver):
    """Takes CcItem from its sequencer, waits the item's ``gap`` cycles and offers it on the
    request port from a falling edge, holding it until a cycle with ``req_ready_o`` high (the
    request is taken at the next rising edge). Between requests it drives random values on
    the request fields with ``req_valid_i`` low. ``res_ready_i`` is low in a random share
    ``hold`` of cycles (0: always high)."""

    def build_phase(self):
        self.pins = ConfigDB().get(self, "", "PINS")
        self.rng = ConfigDB().get(self, "", "RNG")
        self.hold = 0.0

    def _noise(self):
        pins = self.pins
        pins.req_valid.value = 0
        for sig in (pins.req_crc_a, pins.req_adler_a, pins.req_crc_b, pins.req_adler_b,
                    pins.req_len_b):
            sig.value = self.rng.getrandbits(32)

    async def _cycle(self):
        await FallingEdge(self.pins.clk)

    async def _result_ready(self):
        while True:
            await FallingEdge(self.pins.clk)
            self.pins.res_ready.value = int(self.rng.random() >= self.hold)

    async def run_phase(self):
        pins = self.pins
        cocotb.start_soon(self._result_ready())
        while True:
            item = await self.seq_item_port.get_next_item()
            for _ in range(item.gap):
                await self._cycle()
                self._noise()
            while True:
                await self._cycle()
                pins.drive_request(item)
                await ReadOnly()
                if int(pins.req_ready.value):
                    break
            await self._cycle()
            self._noise()
            self.seq_item_port.item_done()

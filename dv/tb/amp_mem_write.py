"""Write side of the host memory: AW, W and B with a programmed response latency and errors."""

import heapq
import logging

import cocotb
from cocotb.triggers import Event, First
from cocotbext.axi.axi_ram import AxiRamWrite
from cocotbext.axi.constants import AxiBurstType

from amp_axi_write import AmpAxiWrite
from amp_clocks import AmpClocks, CoreCycles
from amp_mem_error import RESP_OKAY


class AmpMemWrite(AxiRamWrite):
    """AxiRamWrite that answers B a programmed number of cycles after the last W beat.

    A burst is written to memory at its last W beat unless it takes an error response
    (then nothing of it is written). Each burst is reported to the host memory's listeners as
    an AmpAxiWrite. B responses of one ID keep their order.
    """

    def __init__(self, bus, clock, reset, reset_active_level, mem, host):
        self.host = host
        self._pending = []
        self._seq = 0
        self._last_due = {}
        self._wake = Event()
        self._resp_cr = None
        super().__init__(bus, clock, reset, reset_active_level, mem=mem)
        self.log.setLevel(logging.WARNING)

    def _handle_reset(self, state):
        super()._handle_reset(state)
        if state:
            if self._resp_cr is not None:
                self._resp_cr.cancel()
                self._resp_cr = None
            self._pending.clear()
            self._last_due.clear()

    async def _process_write(self):
        if self._resp_cr is None:
            self._resp_cr = cocotb.start_soon(self._respond())
        while True:
            aw = await self.aw_channel.recv()
            txn = AmpAxiWrite()
            txn.aw_cycle = AmpClocks.cycle()
            txn.awid = int(aw.awid)
            txn.addr = int(aw.awaddr)
            txn.beats = int(aw.awlen) + 1
            txn.size = int(aw.awsize)
            txn.burst = int(aw.awburst)
            self.host.check_burst("write", {"id": txn.awid, "addr": txn.addr, "len": txn.beats,
                                            "size": txn.size, "burst": txn.burst,
                                            "cycle": txn.aw_cycle}, self.byte_lanes)
            self.host.progress()
            num_bytes = 2 ** txn.size
            cur = (txn.addr // num_bytes) * num_bytes
            word_addrs = []
            for n in range(txn.beats):
                w = await self.w_channel.recv()
                self.host.progress()
                word_addr = (cur // self.byte_lanes) * self.byte_lanes
                data = int(w.wdata).to_bytes(self.byte_lanes, "little")
                strb = int(w.wstrb)
                if int(w.wlast) != (n == txn.beats - 1):
                    self.host.violation(f"WLAST {int(w.wlast)} on beat {n} of {txn.beats}: {txn}")
                run_start = None
                for i in range(self.byte_lanes + 1):
                    on = i < self.byte_lanes and (strb >> i) & 1
                    if on and run_start is None:
                        run_start = i
                    elif not on and run_start is not None:
                        txn.ops.append((word_addr + run_start, data[run_start:i]))
                        run_start = None
                word_addrs.append(word_addr)
                if txn.burst != AxiBurstType.FIXED:
                    cur += num_bytes
            txn.w_cycle = AmpClocks.cycle()
            resp = self.host.write_resp(word_addrs, txn.awid)
            txn.bresp = resp
            if resp == RESP_OKAY:
                for addr, chunk in txn.ops:
                    self.mem[addr % self.size:addr % self.size + len(chunk)] = chunk
            due = txn.w_cycle + max(1, self.host.next_write_latency(txn.addr)) - 1
            due += self.host.write_hold(txn)
            due = max(due, self._last_due.get(txn.awid, 0))
            self._last_due[txn.awid] = due
            txn.b_cycle = due
            self._seq += 1
            heapq.heappush(self._pending, (due, self._seq, txn))
            self._wake.set()
            self.host.note_write(txn)

    async def _respond(self):
        while True:
            if not self._pending:
                self._wake.clear()
                await self._wake.wait()
                continue
            due = self._pending[0][0]
            now = AmpClocks.cycle()
            if now < due:
                self._wake.clear()
                await First(CoreCycles(self.clock, due - now), self._wake.wait())
                continue
            _, _, txn = heapq.heappop(self._pending)
            b = self.b_channel._transaction_obj()
            b.bid = txn.awid
            b.bresp = txn.bresp
            await self.b_channel.send(b)
            self.host.progress()

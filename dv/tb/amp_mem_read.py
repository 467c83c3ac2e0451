"""Read side of the host memory: AR and R with a programmed latency and error responses."""

import heapq
import logging

import cocotb
from cocotb.triggers import ClockCycles, Event, First
from cocotbext.axi.axi_ram import AxiRamRead
from cocotbext.axi.constants import AxiBurstType

from amp_clocks import AmpClocks
from amp_mem_error import RESP_OKAY


class AmpMemRead(AxiRamRead):
    """AxiRamRead whose bursts wait a programmed latency and may answer with an error.

    Every AR is taken at once (no limit on reads in flight), stamped, and answered when its
    latency has passed: the first R beat is offered ``latency`` core cycles after the AR
    handshake. Bursts of one ID keep their order; bursts of different IDs return in order of
    their due cycles, so a random latency returns them out of order across IDs; with the host
    memory's ``read_reorder`` the due bursts of different IDs leave in random order (see
    AmpHostMem.set_read_reorder).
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
            self.host.reads_in_flight.clear()

    async def _process_read(self):
        if self._resp_cr is None:
            self._resp_cr = cocotb.start_soon(self._respond())
        while True:
            ar = await self.ar_channel.recv()
            now = AmpClocks.cycle()
            burst = {
                "id": int(ar.arid),
                "addr": int(ar.araddr),
                "len": int(ar.arlen) + 1,
                "size": int(ar.arsize),
                "burst": int(ar.arburst),
                "cycle": now,
            }
            self.host.check_burst("read", burst, self.byte_lanes)
            due = now + max(1, self.host.next_read_latency()) - 1
            due = max(due, self._last_due.get(burst["id"], 0))
            self._last_due[burst["id"]] = due
            self._seq += 1
            heapq.heappush(self._pending, (due, self._seq, burst))
            self.host.reads_in_flight[self._seq] = burst
            self.host.note_read(burst)
            self._wake.set()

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
                await First(ClockCycles(self.clock, due - now), self._wake.wait())
                continue
            if self.host.read_reorder:
                entry = self._pick_due(now)
                self._pending.remove(entry)
                heapq.heapify(self._pending)
            else:
                entry = heapq.heappop(self._pending)
            _, seq, burst = entry
            self.host.r_log.append((now, burst["id"], seq))
            await self._send_burst(burst)
            self.host.reads_in_flight.pop(seq, None)

    def _pick_due(self, now: int):
        """A random due burst among those that are the oldest pending burst of their ID."""
        oldest = {}
        for entry in self._pending:
            burst_id = entry[2]["id"]
            if burst_id not in oldest or entry[1] < oldest[burst_id][1]:
                oldest[burst_id] = entry
        due = sorted(e for e in oldest.values() if e[0] <= now)
        return due[self.host.rng.randrange(len(due))]

    async def _send_burst(self, burst):
        num_bytes = 2 ** burst["size"]
        addr = (burst["addr"] // num_bytes) * num_bytes
        resps = self.host.read_resps(burst)
        for n in range(burst["len"]):
            word_addr = (addr // self.byte_lanes) * self.byte_lanes
            r = self.r_channel._transaction_obj()
            r.rid = burst["id"]
            r.rlast = n == burst["len"] - 1
            r.rresp = resps[n]
            if resps[n] == RESP_OKAY:
                data = self.mem[word_addr % self.size:word_addr % self.size + self.byte_lanes]
            else:
                data = bytes(self.byte_lanes)
            r.rdata = int.from_bytes(data, "little")
            await self.r_channel.send(r)
            self.host.progress()
            if burst["burst"] != AxiBurstType.FIXED:
                addr += num_bytes

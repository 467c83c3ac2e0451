"""Read side of the host memory: AR and R with a programmed latency and error responses."""

import heapq
import logging

import cocotb
from cocotb.triggers import Event, First
from cocotbext.axi.axi_ram import AxiRamRead
from cocotbext.axi.constants import AxiBurstType

from amp_clocks import AmpClocks, CoreCycles
from amp_mem_error import RESP_OKAY


class AmpMemRead(AxiRamRead):
    """AxiRamRead whose bursts wait a programmed latency and may answer with an error.

    Every AR is taken at once (no limit on reads in flight), stamped, and answered when its
    latency has passed: the first R beat is offered ``latency`` core cycles after the AR
    handshake. Bursts of one ID keep their order; bursts of different IDs return in order of
    their due cycles, so a random latency returns them out of order across IDs; with the host
    memory's ``read_reorder`` the due bursts of different IDs leave in random order (see
    AmpHostMem.set_read_reorder), and with its ``read_interleave`` (a count) the beats of up
    to that many due bursts of different IDs are sent interleaved, a random one each beat.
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
        active = []  # interleave: bursts whose beats are being sent, [entry, next beat, resps]
        while True:
            now = AmpClocks.cycle()
            if self.host.read_interleave:
                self._fill_active(active, now)
                if active:
                    await self._send_interleaved(active)
                    continue
            if not self._pending:
                self._wake.clear()
                await self._wake.wait()
                continue
            due = self._pending[0][0]
            if now < due:
                self._wake.clear()
                await First(CoreCycles(self.clock, due - now), self._wake.wait())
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

    def _fill_active(self, active, now: int):
        """Interleave: take due bursts, the oldest of an ID not already being sent, up to
        the host memory's ``read_interleave`` count."""
        busy = {a[0][2]["id"] for a in active}
        while len(active) < self.host.read_interleave and self._pending:
            oldest = {}
            for entry in self._pending:
                burst_id = entry[2]["id"]
                if burst_id in busy:
                    continue
                if burst_id not in oldest or entry[1] < oldest[burst_id][1]:
                    oldest[burst_id] = entry
            due = sorted(e for e in oldest.values() if e[0] <= now)
            if not due:
                return
            entry = due[self.host.rng.randrange(len(due))]
            self._pending.remove(entry)
            heapq.heapify(self._pending)
            burst = entry[2]
            self.host.r_log.append((now, burst["id"], entry[1]))
            active.append([entry, 0, self.host.read_resps(burst)])
            busy.add(burst["id"])

    async def _send_interleaved(self, active):
        """One beat of a burst picked at random among the active ones (AXI4 lets R beats of
        different IDs interleave; beats of one ID stay in order)."""
        item = active[self.host.rng.randrange(len(active))]
        entry, n, resps = item
        burst = entry[2]
        await self._send_beat(burst, n, resps[n])
        item[1] += 1
        if item[1] == burst["len"]:
            active.remove(item)
            self.host.reads_in_flight.pop(entry[1], None)

    async def _send_beat(self, burst, n: int, resp: int):
        num_bytes = 2 ** burst["size"]
        addr = (burst["addr"] // num_bytes) * num_bytes
        if burst["burst"] != AxiBurstType.FIXED:
            addr += n * num_bytes
        word_addr = (addr // self.byte_lanes) * self.byte_lanes
        r = self.r_channel._transaction_obj()
        r.rid = burst["id"]
        r.rlast = n == burst["len"] - 1
        r.rresp = resp
        if resp == RESP_OKAY:
            data = self.mem[word_addr % self.size:word_addr % self.size + self.byte_lanes]
        else:
            data = bytes(self.byte_lanes)
        r.rdata = int.from_bytes(data, "little")
        await self.r_channel.send(r)
        self.host.progress()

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
        resps = self.host.read_resps(burst)
        for n in range(burst["len"]):
            await self._send_beat(burst, n, resps[n])

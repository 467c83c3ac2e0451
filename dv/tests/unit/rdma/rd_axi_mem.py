"""Host memory of the read-DMA testbench: cocotbext-axi AxiRamRead behind a latency, reorder
and error-injection model, with the AXI4 read-channel checks of the manager port."""

import collections

from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiRamRead, AxiReadBus
from pyuvm import ConfigDB, uvm_component

from unit_clock import cycle

RESP_OKAY = 0
BURST_INCR = 1
ARCACHE = 0b0011
PAGE = 4096
MAX_BEATS = 8


class RdBurst:
    """One accepted AR: its ID, beat address, beats, per-beat RRESP, the cycle its data may
    start returning, the beats the memory has served and the beats sent to the DMA."""

    def __init__(self, arid, addr, beats, resp, due, seq):
        self.arid = arid
        self.addr = addr
        self.beats = beats
        self.resp = resp
        self.due = due
        self.seq = seq
        self.data = []
        self.sent = 0


class RdAxiMem(uvm_component):
    """AR from the DMA: checked (INCR, at most 8 beats, arsize of the bus, aligned, inside one
    4 KiB page, arcache and arprot as the unit page gives, beats inside a requested range, ID
    not in flight, bursts in flight at most the configuration's limit), stamped and passed at
    once to the AxiRamRead on the ram_axi_* channels. Its data return to the DMA no earlier
    than ``latency`` cycles after the AR (a fixed value or a random (low, high) range). With
    ``reorder`` the bursts whose data are due return in random order, and beats of different
    IDs interleave (``switch`` is the chance of changing burst at a beat); otherwise in AR
    order. ``r_gap`` idles R, ``ar_pause`` holds arready low. Beats whose address is in
    ``err_beats`` return that RRESP. ``errors`` lists every protocol fault."""

    def build_phase(self):
        self.errors = []
        self.latency = (20, 120)
        self.reorder = True
        self.switch = 0.3
        self.r_gap = 0.0
        self.ar_pause = 0.0
        self.err_beats = {}
        self.allowed = set()
        self.max_in_flight = 0
        self.ar_count = 0
        self.r_count = 0
        self.ar_log = []

    def connect_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.cfg = ConfigDB().get(self, "", "CONFIG")
        self.rng = ConfigDB().get(self, "", "RNG")
        self.db = self.cfg.axi_data_w // 8
        self.mo = self.cfg.max_rd_outstanding
        self.ram = None

    def start_ram(self):
        """Creates the AxiRamRead (before reset is released); returns it for loading."""
        dut = self.dut
        bus = AxiReadBus.from_prefix(dut, "ram_axi")
        self.ram = AxiRamRead(bus, dut.clk_i, dut.rst_ni, reset_active_level=False,
                              size=2**48)
        return self.ram

    def error(self, text):
        self.errors.append(f"cycle {cycle()}: AXI: {text}")

    def allow(self, addr, length):
        """Marks the beats of a requested byte range as readable."""
        db = self.db
        for beat in range(addr // db, (addr + length - 1) // db + 1):
            self.allowed.add(beat * db)

    def in_flight_ids(self):
        return sorted(self.in_flight)

    def _latency(self):
        if isinstance(self.latency, tuple):
            return self.rng.randint(*self.latency)
        return self.latency

    def _check_ar(self, arid, addr, arlen, size, burst, cache, prot):
        db = self.db
        beats = arlen + 1
        if burst != BURST_INCR:
            self.error(f"arburst {burst}, not INCR")
        if beats > MAX_BEATS:
            self.error(f"burst of {beats} beats (at most {MAX_BEATS})")
        if (1 << size) != db:
            self.error(f"arsize {size} for a {db}-byte bus")
        if addr % db:
            self.error(f"araddr {addr:#x} not aligned to {db} bytes")
        if addr // PAGE != (addr + beats * db - 1) // PAGE:
            self.error(f"burst at {addr:#x} of {beats} beats crosses a 4 KiB boundary")
        if cache != ARCACHE or prot != 0:
            self.error(f"arcache {cache:#06b} arprot {prot:#05b}")
        if arid in self.in_flight:
            self.error(f"ARID {arid} reused before the last beat of its burst")
        if len(self.in_flight) + 1 > self.mo:
            self.error(f"{len(self.in_flight) + 1} bursts in flight, limit {self.mo}")
        for k in range(beats):
            if addr + k * db not in self.allowed:
                self.error(f"burst at {addr:#x} reads beat {addr + k * db:#x}, outside every "
                           f"requested range")
                break

    def _reset_state(self):
        self.in_flight = {}
        self.ram_ar_q = collections.deque()
        self.ram_wait = collections.deque()
        self.ram_ar_cur = None
        self.r_cur = None
        self.r_burst = None
        self.seq = 0

    async def run_phase(self):
        dut = self.dut
        clk = dut.clk_i
        self._reset_state()
        dut.m_axi_arready.value = 0
        dut.m_axi_rvalid.value = 0
        dut.m_axi_rid.value = 0
        dut.m_axi_rdata.value = 0
        dut.m_axi_rresp.value = 0
        dut.m_axi_rlast.value = 0
        dut.ram_axi_arvalid.value = 0
        dut.ram_axi_arid.value = 0
        dut.ram_axi_araddr.value = 0
        dut.ram_axi_arlen.value = 0
        dut.ram_axi_arsize.value = 0
        dut.ram_axi_arburst.value = BURST_INCR
        dut.ram_axi_rready.value = 1
        arready = 0
        ram_arvalid = 0
        while True:
            await RisingEdge(clk)
            now = cycle()
            if not int(dut.rst_ni.value):
                self._reset_state()
                arready = 0
                ram_arvalid = 0
                dut.m_axi_arready.value = 0
                dut.m_axi_rvalid.value = 0
                dut.ram_axi_arvalid.value = 0
                continue
            # AR from the DMA.
            if arready and int(dut.m_axi_arvalid.value):
                arid = int(dut.m_axi_arid.value)
                addr = int(dut.m_axi_araddr.value)
                arlen = int(dut.m_axi_arlen.value)
                self._check_ar(arid, addr, arlen, int(dut.m_axi_arsize.value),
                               int(dut.m_axi_arburst.value), int(dut.m_axi_arcache.value),
                               int(dut.m_axi_arprot.value))
                beats = min(arlen + 1, MAX_BEATS * 32)
                resp = [self.err_beats.get(addr + k * self.db, RESP_OKAY) for k in range(beats)]
                burst = RdBurst(arid, addr, beats, resp, now + self._latency(), self.seq)
                self.seq += 1
                self.in_flight[arid] = burst
                self.max_in_flight = max(self.max_in_flight, len(self.in_flight))
                self.ram_ar_q.append(burst)
                self.ram_wait.append(burst)
                self.ar_count += 1
                self.ar_log.append((now, arid, addr, beats))
            # R beat taken by the DMA.
            if self.r_cur is not None and int(dut.m_axi_rready.value):
                b = self.r_cur
                b.sent += 1
                self.r_count += 1
                if b.sent == b.beats:
                    del self.in_flight[b.arid]
                    self.r_burst = None
                self.r_cur = None
            # AR to the memory model, and its R beats (in AR order).
            if ram_arvalid and int(dut.ram_axi_arready.value):
                ram_arvalid = 0
            if int(dut.ram_axi_rvalid.value):
                b = self.ram_wait[0]
                b.data.append(int(dut.ram_axi_rdata.value))
                if len(b.data) == b.beats:
                    self.ram_wait.popleft()
            if not ram_arvalid and self.ram_ar_q:
                b = self.ram_ar_q.popleft()
                dut.ram_axi_arid.value = b.arid
                dut.ram_axi_araddr.value = b.addr
                dut.ram_axi_arlen.value = b.beats - 1
                dut.ram_axi_arsize.value = (self.db - 1).bit_length()
                ram_arvalid = 1
            dut.ram_axi_arvalid.value = ram_arvalid
            # R to the DMA: hold an offered beat until taken, else pick the next one.
            if self.r_cur is None:
                self._pick_beat(now)
            # AR ready.
            arready = 0 if (self.ar_pause and self.rng.random() < self.ar_pause) else 1
            dut.m_axi_arready.value = arready

    def _pick_beat(self, now):
        dut = self.dut
        if self.r_gap and self.rng.random() < self.r_gap:
            dut.m_axi_rvalid.value = 0
            return
        ready = [b for b in self.in_flight.values() if b.due <= now and len(b.data) > b.sent]
        if not self.reorder:
            oldest = min(self.in_flight.values(), key=lambda b: b.seq, default=None)
            ready = [b for b in ready if b is oldest]
        b = None
        if self.r_burst in ready and (not self.reorder or self.rng.random() >= self.switch):
            b = self.r_burst
        elif ready:
            b = self.rng.choice(ready) if self.reorder else ready[0]
        if b is None:
            dut.m_axi_rvalid.value = 0
            return
        self.r_burst = b
        self.r_cur = b
        k = b.sent
        dut.m_axi_rid.value = b.arid
        dut.m_axi_rdata.value = b.data[k] if b.resp[k] == RESP_OKAY else 0
        dut.m_axi_rresp.value = b.resp[k]
        dut.m_axi_rlast.value = int(k == b.beats - 1)
        dut.m_axi_rvalid.value = 1

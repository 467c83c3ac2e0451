"""Host memory of the top-level testbench, on the AXI4 manager port of amp_cde_top."""

import random

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiBus, AxiReadBus
from cocotbext.axi.axi_ram import AxiRam
from cocotbext.axi.memory import Memory

from amp_clocks import AmpClocks
from amp_mem_aw_hold import AmpMemAwHold
from amp_mem_error import RESP_OKAY, AmpMemError
from amp_mem_read import AmpMemRead
from amp_mem_write import AmpMemWrite

HOST_MEM_BYTES = 2 ** 48
CHANNELS = ("ar", "r", "aw", "w", "b")


class AmpHostMem(AxiRam):
    """cocotbext-axi AxiRam (2**48 bytes, sparse) with a programmed read latency (fixed or
    random per burst), a write-response latency (or one per address range), back-pressure on
    every channel and address ranges that answer SLVERR or DECERR.

    Listeners: ``write_listeners`` get every AmpAxiWrite at its last W beat;
    ``read_listeners`` get every read burst (dict) at its AR. ``violations`` collects protocol
    faults the memory sees (burst type and size, 4 KiB crossings, WLAST placement).
    ``progress_count`` counts AXI events, for the watchdog. ``ar_log`` lists (cycle, ARID,
    address) of every read burst, so a test can see IDs reused; ``r_log`` lists (cycle, ARID,
    AR sequence number) of every burst in the order its R beats start.

    ``set_read_reorder`` returns due bursts of different IDs in random order, also at a fixed
    latency; ``set_read_interleave`` interleaves the R beats of bursts of different IDs;
    ``set_max_reads`` holds ARREADY low while that many bursts are in flight;
    ``hold_write_response`` delays the B of the burst that writes a chosen byte. With
    ``read_only`` only the AR and R channels are connected (a bench without write channels).
    """

    def __init__(self, dut, clock, reset, seed: int = 1, size: int = HOST_MEM_BYTES,
                 prefix: str = "m_axi", read_only: bool = False):
        Memory.__init__(self, size)
        self.rng = random.Random(seed)
        self.seed = seed
        self.read_latency = (2, 2)
        self.write_latency = (2, 2)
        self.write_latency_ranges = []  # (lo, hi, cycles): set_write_latency_range
        self.errors = []
        self.write_listeners = []
        self.read_listeners = []
        self.violations = []
        self.reads_in_flight = {}
        self.progress_count = 0
        self.max_reads_in_flight = 0
        self.max_burst_len = 8
        self.ar_log = []
        self.r_log = []
        self.read_reorder = False
        self.read_interleave = 0
        self.max_reads = None
        self.b_holds = []  # [byte address, extra cycles] not yet met by a write burst
        self._ar_random = None
        self._clock = clock
        self._pauses_by_channel = {}  # channel -> generator of its pause, one value a cycle
        self._pause_task = None
        if read_only:
            self.write_if = None
            read_bus = AxiReadBus.from_prefix(dut, prefix)
        else:
            bus = AxiBus.from_prefix(dut, prefix)
            self.write_if = AmpMemWrite(bus.write, clock, reset, False, mem=self.mem, host=self)
            read_bus = bus.read
        self.read_if = AmpMemRead(read_bus, clock, reset, False, mem=self.mem, host=self)

    # Latency -------------------------------------------------------------------------------
    def set_read_latency(self, lo: int, hi: int = None):
        """Cycles from AR to the first R beat: ``lo`` fixed, or uniform in ``lo .. hi``."""
        self.read_latency = (lo, lo if hi is None else hi)

    def set_write_latency(self, lo: int, hi: int = None):
        """Cycles from the last W beat of a burst to its B response."""
        self.write_latency = (lo, lo if hi is None else hi)

    def set_write_latency_range(self, lo: int, hi: int, cycles: int):
        """Write bursts that start in ``lo .. hi - 1`` take ``cycles`` from their last W beat
        to their B response instead of the write latency (B responses of one ID still keep
        their order)."""
        self.write_latency_ranges.append((lo, hi, cycles))

    def next_read_latency(self) -> int:
        lo, hi = self.read_latency
        return lo if lo == hi else self.rng.randint(lo, hi)

    def next_write_latency(self, addr: int = None) -> int:
        for lo_addr, hi_addr, cycles in self.write_latency_ranges:
            if addr is not None and lo_addr <= addr < hi_addr:
                return cycles
        lo, hi = self.write_latency
        return lo if lo == hi else self.rng.randint(lo, hi)

    def hold_write_response(self, addr: int, cycles: int):
        """The B of the first write burst from now on that writes byte ``addr`` (a strobed
        byte) comes ``cycles`` later than the write latency gives; later B of the same ID stay
        behind it, as AXI orders them."""
        self.b_holds.append([addr, cycles])

    def write_hold(self, txn) -> int:
        """Extra B delay of burst ``txn`` (AmpAxiWrite) from ``hold_write_response``, each
        hold taken once; the burst keeps it as ``b_hold``."""
        for hold in self.b_holds:
            addr, cycles = hold
            if any(a <= addr < a + len(d) for a, d in txn.ops):
                self.b_holds.remove(hold)
                txn.b_hold = cycles
                return cycles
        return 0

    # Ordering and reads in flight -----------------------------------------------------------
    def set_read_reorder(self, on: bool = True):
        """With ``on``, each time the R channel can take a burst, one of the bursts whose
        latency has passed is picked at random among those that are the oldest of their ID
        (bursts of one ID stay in order). The R channel then queues at most two beats ahead,
        so that due bursts wait for the channel and the pick has a choice; it still sends a
        beat every cycle while bursts are due."""
        self.read_reorder = on
        self.read_if.r_channel.queue_occupancy_limit = 2 if on else -1

    def set_read_interleave(self, count: int = 4):
        """Send the R beats of up to ``count`` due bursts of different IDs interleaved, the
        burst of each beat picked at random (0: each burst's beats back to back). Bursts of
        one ID are never interleaved and keep their order. Also queues at most two beats
        ahead on the R channel, as ``set_read_reorder`` does."""
        self.read_interleave = count
        self.read_if.r_channel.queue_occupancy_limit = 2 if count or self.read_reorder else -1

    def set_max_reads(self, count: int = None):
        """Hold ARREADY low while ``count`` read bursts are in flight (None: no limit)."""
        self.max_reads = count
        self._apply_ar_pause()

    def _reads_full(self) -> bool:
        # The pause takes effect at the next clock edge and an AR taken there is counted one
        # cycle later: keep two places for the bursts that can still arrive meanwhile.
        taken = len(self.reads_in_flight) + self.read_if.ar_channel.count()
        return self.max_reads is not None and taken + 2 > self.max_reads

    def _ar_pauses(self):
        while True:
            random_pause = next(self._ar_random) if self._ar_random is not None else False
            yield random_pause or self._reads_full()

    def _apply_ar_pause(self):
        channel = self.read_if.ar_channel
        if self.max_reads is None and self._ar_random is None:
            self._set_pauses(channel, None)
        else:
            self._set_pauses(channel, self._ar_pauses())

    # Back-pressure -------------------------------------------------------------------------
    def set_backpressure(self, prob: float, seed: int = None, channels=CHANNELS):
        """Pause each named channel in a random ``prob`` share of cycles (ready low on AR, AW
        and W; valid held back on R and B). ``prob`` 0 removes the pauses."""
        ports = {"r": self.read_if.r_channel}
        if self.write_if is not None:
            ports.update({"aw": self.write_if.aw_channel, "w": self.write_if.w_channel,
                          "b": self.write_if.b_channel})
        base = self.seed if seed is None else seed
        for index, name in enumerate(channels):
            if name == "ar":
                self._ar_random = self._pauses(prob, base * 16 + index) if prob > 0 else None
                self._apply_ar_pause()
            elif name not in ports:
                continue
            elif prob <= 0:
                self._set_pauses(ports[name], None)
            else:
                self._set_pauses(ports[name], self._pauses(prob, base * 16 + index))

    def _set_pauses(self, channel, generator):
        """Drive ``channel.pause`` from ``generator``, one value a core cycle, the first at
        once (as cocotbext-axi's own pause generator does); None removes the pauses and leaves
        the channel running. One task steps every channel's generator at each rising edge, in
        the order the channels were given them: one coroutine resumption a cycle in all
        instead of one a channel (each resumption costs simulation speed)."""
        channel.clear_pause_generator()
        self._pauses_by_channel.pop(channel, None)
        if generator is None:
            channel.pause = False
            return
        value = next(generator, None)
        if value is None:
            return
        channel.pause = value
        self._pauses_by_channel[channel] = generator
        if self._pause_task is None:
            self._pause_task = cocotb.start_soon(self._run_pauses())

    async def _run_pauses(self):
        edge = RisingEdge(self._clock)
        try:
            while self._pauses_by_channel:
                await edge
                for channel, generator in list(self._pauses_by_channel.items()):
                    value = next(generator, None)
                    if value is None:
                        del self._pauses_by_channel[channel]
                    else:
                        channel.pause = value
        finally:
            self._pause_task = None

    @staticmethod
    def _pauses(prob: float, seed: int):
        rng = random.Random(seed)
        while True:
            yield rng.random() < prob

    def set_aw_hold(self, mode: str) -> AmpMemAwHold:
        """Hold AWREADY of each burst until its W has been seen (``mode`` "wvalid": its
        first WVALID; "wlast": its last W beat taken); see AmpMemAwHold."""
        self.aw_hold = AmpMemAwHold(self.write_if, mode)
        self.aw_hold.start(cocotb.start_soon)
        return self.aw_hold

    # Error responses -----------------------------------------------------------------------
    def add_error(self, lo: int, hi: int, resp: int, channel: str = "read", beats=None,
                  count=None, position: str = None, skip: int = 0) -> AmpMemError:
        err = AmpMemError(lo, hi, resp, channel,
                          None if beats is None else frozenset(beats), count, position, skip)
        self.errors.append(err)
        return err

    def clear_errors(self):
        self.errors.clear()

    def read_resps(self, burst) -> list:
        """RRESP of each beat of a read burst (called when the burst is answered)."""
        resps = [RESP_OKAY] * burst["len"]
        lanes = self.read_if.byte_lanes
        base = (burst["addr"] // lanes) * lanes
        for err in self.errors:
            picked = [n for n in range(burst["len"])
                      if err.selects("read", base + n * lanes, n, burst["len"])]
            if not picked or err.pass_burst():
                continue
            if err.count is not None and err.hits >= err.count:
                continue
            for n in picked:
                resps[n] = err.resp
            err.hits += 1
            err.cycles.append(burst["cycle"])
            err.ids.append(burst["id"])
            err.in_flight.append([b["addr"] for b in self.reads_in_flight.values()
                                  if b is not burst])
        return resps

    def write_resp(self, word_addrs: list, awid: int = None) -> int:
        """BRESP of one write burst from the word address of each of its beats; an error
        counts once a burst."""
        resp = RESP_OKAY
        beats = len(word_addrs)
        for err in self.errors:
            picked = [n for n, addr in enumerate(word_addrs)
                      if err.selects("write", addr, n, beats)]
            if not picked or err.pass_burst():
                continue
            if err.count is not None and err.hits >= err.count:
                continue
            err.hits += 1
            err.cycles.append(AmpClocks.cycle())
            err.ids.append(awid)
            err.in_flight.append([b["addr"] for b in self.reads_in_flight.values()])
            if resp == RESP_OKAY:
                resp = err.resp
        return resp

    # Observation ---------------------------------------------------------------------------
    def progress(self):
        self.progress_count += 1

    def violation(self, text: str):
        self.violations.append(text)

    def check_burst(self, kind: str, burst: dict, lanes: int):
        """Protocol checks the memory can make on an address phase (the SystemVerilog checker
        makes them too; these catch a build without it)."""
        size_ok = 2 ** burst["size"] == lanes
        if burst["burst"] != 1:
            self.violation(f"{kind} burst type {burst['burst']} (INCR only): {burst}")
        if not size_ok:
            self.violation(f"{kind} AxSIZE {burst['size']} is not the bus width: {burst}")
        if not 1 <= burst["len"] <= self.max_burst_len:
            self.violation(f"{kind} burst of {burst['len']} beats: {burst}")
        first = burst["addr"] & ~(lanes - 1)
        last = first + burst["len"] * lanes - 1
        if first >> 12 != last >> 12:
            self.violation(f"{kind} burst crosses a 4 KiB boundary: {burst}")

    def note_read(self, burst: dict):
        self.progress_count += 1
        self.ar_log.append((burst["cycle"], burst["id"], burst["addr"]))
        self.max_reads_in_flight = max(self.max_reads_in_flight, len(self.reads_in_flight))
        for listener in self.read_listeners:
            listener(burst)

    def note_write(self, txn):
        for listener in self.write_listeners:
            listener(txn)

    def reads_in_range(self, lo: int, hi: int) -> int:
        """Read bursts in flight (AR taken, last beat not yet offered) that start in range."""
        return sum(1 for b in self.reads_in_flight.values() if lo <= b["addr"] < hi)

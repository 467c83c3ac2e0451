"""AW/W ordering mode of the host memory: AWREADY held until the burst's W has been seen."""

from cocotb.triggers import RisingEdge

from amp_clocks import AmpClocks

MODES = ("wvalid", "wlast")


class AmpMemAwHold:
    """Holds the memory's AWREADY low for each write burst until its W has been seen, as the
    AXI specification allows a subordinate to do (section A3.3.1, "Dependencies between channel
    handshake signals"); the manager must not wait for AWREADY before it drives W.

    ``mode`` "wvalid": AWREADY for the n-th burst rises only after WVALID of the n-th burst's
    first beat has been seen on the bus (with or without WREADY). ``mode`` "wlast": only after
    the n-th burst's last W beat has been taken (W of a whole burst before its AW); the W
    channel then takes beats without a queue limit, so that the memory can hold a whole burst
    before its AW.

    The gate sits in the AW sink's ``full()``, which the sink evaluates right after each clock
    edge's handshake, so the AW count it sees is exact and AWREADY falls in the cycle after the
    AW it allowed; the W side is sampled at each rising edge (a one-cycle-late view only holds
    AWREADY longer). ``aw_wait_cycles`` counts the cycles an AW was valid while held, so a test
    can show that the mode was exercised.
    """

    def __init__(self, write_if, mode: str):
        if mode not in MODES:
            raise ValueError(f"AW hold mode {mode!r}, not one of {MODES}")
        self.mode = mode
        self.aw = write_if.aw_channel
        self.w_bus = write_if.w_channel.bus
        self.aw_bus = self.aw.bus
        self.clock = write_if.clock
        self.aw_taken = 0  # AW handshakes of the sink
        self.w_started = 0  # bursts whose first W beat has been seen valid
        self.w_ended = 0  # bursts whose last W beat has been taken
        self.aw_wait_cycles = 0
        self.w_lead_max = 0  # most bursts whose W was seen before their AW was taken
        self._in_burst = False
        self._orig_dequeue = self.aw._dequeue
        self.aw.full = self._full
        if mode == "wlast":
            write_if.w_channel.queue_occupancy_limit = -1
        self.task = None

    def _allowed(self) -> int:
        return self.w_started if self.mode == "wvalid" else self.w_ended

    def _full(self) -> bool:
        # Called by the sink after it sampled this edge's handshake: its queue holds every AW
        # taken that the write process has not yet received.
        taken = self.aw_taken + self.aw.count()
        return taken >= self._allowed()

    def start(self, start_soon):
        """Wrap the sink's dequeue (counting AWs received) and start the W watcher."""
        orig = self._orig_dequeue

        def dequeue(item):
            self.aw_taken += 1
            orig(item)

        self.aw._dequeue = dequeue
        self.task = start_soon(self._watch())

    async def _watch(self):
        w = self.w_bus
        aw = self.aw_bus
        edge = RisingEdge(self.clock)
        while True:
            await edge
            wvalid = w.wvalid.value.is_resolvable and int(w.wvalid.value)
            wready = w.wready.value.is_resolvable and int(w.wready.value)
            wlast = w.wlast.value.is_resolvable and int(w.wlast.value)
            before = self._allowed()
            if wvalid and not self._in_burst:
                self._in_burst = True
                self.w_started += 1
            if wvalid and wready and wlast:
                self._in_burst = False
                self.w_ended += 1
            awvalid = aw.awvalid.value.is_resolvable and int(aw.awvalid.value)
            awready = aw.awready.value.is_resolvable and int(aw.awready.value)
            if awvalid and not awready:
                self.aw_wait_cycles += 1
            taken = self.aw_taken + self.aw.count()
            self.w_lead_max = max(self.w_lead_max, self.w_started - taken)
            if self._allowed() != before:
                self.aw.wake_event.set()

    def __str__(self):
        return (f"AW hold {self.mode}: {self.aw_taken} AW received, {self.w_started} W bursts "
                f"started, {self.w_ended} ended, AW held {self.aw_wait_cycles} cycles, W ahead "
                f"of AW by up to {self.w_lead_max} bursts at {AmpClocks.cycle()}")

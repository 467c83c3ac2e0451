"""Reads and writes outstanding on the AXI4 manager port, counted from the bus signals."""

import cocotb
from cocotb.triggers import RisingEdge

from amp_clocks import AmpClocks


def _high(signal) -> bool:
    value = signal.value
    return value.is_resolvable and bool(int(value))


class AmpAxiLimits:
    """Samples m_axi at every rising edge of the core clock: a read is outstanding from its AR
    handshake to the handshake of its RLAST beat, a write from its AW handshake to its B
    handshake (doc/integration.rst, "Memory traffic": at most ``max_rd_outstanding`` reads
    and ``max_wr_outstanding`` writes). Keeps the most seen at once (``rd_max``, ``wr_max``)
    with the first cycle each was reached, and reports every cycle past a limit in
    ``errors`` (the first few). A B or RLAST with nothing outstanding is reported too.
    ``start()`` runs it; tests that want the figures start it (it costs a little simulation
    speed)."""

    def __init__(self, dut, rd_limit: int, wr_limit: int, prefix: str = "m_axi"):
        self.dut = dut
        self.clk = dut.clk_i
        self.sig = {name: getattr(dut, f"{prefix}_{name}") for name in (
            "arvalid", "arready", "rvalid", "rready", "rlast", "awvalid", "awready",
            "bvalid", "bready")}
        self.rd_limit = rd_limit
        self.wr_limit = wr_limit
        self.rd = 0
        self.wr = 0
        self.rd_max = 0
        self.wr_max = 0
        self.rd_max_cycle = None
        self.wr_max_cycle = None
        self.rd_at_limit = 0  # cycles with exactly the read limit outstanding
        self.wr_at_limit = 0
        self.errors = []
        self.task = None
        # Called when a new read maximum is seen; its answer is kept in rd_max_what.
        self.describe = None
        self.rd_max_what = None

    def start(self):
        if self.task is None:
            self.task = cocotb.start_soon(self._run())
        return self

    def reset(self):
        """Forget what is outstanding (after a reset of the block and the memory)."""
        self.rd = 0
        self.wr = 0

    def _error(self, text: str):
        if len(self.errors) < 20:
            self.errors.append(text)

    async def _run(self):
        s = self.sig
        edge = RisingEdge(self.clk)
        while True:
            await edge
            if not self.dut.rst_ni.value.is_resolvable or not int(self.dut.rst_ni.value):
                self.reset()
                continue
            if _high(s["arvalid"]) and _high(s["arready"]):
                self.rd += 1
            if _high(s["rvalid"]) and _high(s["rready"]) and _high(s["rlast"]):
                self.rd -= 1
            if _high(s["awvalid"]) and _high(s["awready"]):
                self.wr += 1
            if _high(s["bvalid"]) and _high(s["bready"]):
                self.wr -= 1
            self._note()

    def _note(self):
        now = AmpClocks.cycle()
        if self.rd < 0 or self.wr < 0:
            self._error(f"cycle {now}: an RLAST or B with nothing outstanding (reads {self.rd}, "
                        f"writes {self.wr})")
            self.rd = max(self.rd, 0)
            self.wr = max(self.wr, 0)
        if self.rd > self.rd_max:
            self.rd_max, self.rd_max_cycle = self.rd, now
            if self.describe is not None:
                self.rd_max_what = self.describe()
        if self.wr > self.wr_max:
            self.wr_max, self.wr_max_cycle = self.wr, now
        self.rd_at_limit += self.rd == self.rd_limit
        self.wr_at_limit += self.wr == self.wr_limit
        if self.rd > self.rd_limit:
            self._error(f"cycle {now}: {self.rd} reads outstanding, over the limit of "
                        f"{self.rd_limit}")
        if self.wr > self.wr_limit:
            self._error(f"cycle {now}: {self.wr} writes outstanding, over the limit of "
                        f"{self.wr_limit}")

    def __str__(self):
        return (f"AXI outstanding: reads at most {self.rd_max} of {self.rd_limit} (first at "
                f"cycle {self.rd_max_cycle}, {self.rd_at_limit} cycles at the limit), writes "
                f"at most {self.wr_max} of {self.wr_limit} (first at cycle {self.wr_max_cycle}, "
                f"{self.wr_at_limit} cycles at the limit)")

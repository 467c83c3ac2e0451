"""One AXI4 write burst as the host memory took it from the AW, W and B channels."""

from pyuvm import uvm_sequence_item


class AmpAxiWrite(uvm_sequence_item):
    """A write burst: ID, address, beats, the bytes written (by strobe), response and cycles.

    ``ops`` lists ``(address, bytes)`` runs of strobed bytes in beat order; ``aw_cycle`` is the
    core cycle of the AW handshake, ``w_cycle`` that of the last W beat, ``b_cycle`` the cycle
    the B response was scheduled. ``kind`` is set by the monitor: "cmpl", "msi" or "data".
    """

    def __init__(self, name="axi_write"):
        super().__init__(name)
        self.awid = 0
        self.addr = 0
        self.beats = 0
        self.size = 0
        self.burst = 1
        self.bresp = 0
        self.ops = []
        self.aw_cycle = 0
        self.w_cycle = 0
        self.b_cycle = 0
        self.b_hold = 0  # extra B delay the host memory was told to add (hold_write_response)
        self.kind = "data"

    def byte_span(self):
        """(lowest, one past the highest) strobed byte address, or None with no strobe."""
        if not self.ops:
            return None
        return (min(a for a, _ in self.ops), max(a + len(d) for a, d in self.ops))

    def data(self) -> bytes:
        """The strobed bytes in address order (contiguous writes)."""
        return b"".join(d for _, d in sorted(self.ops))

    def __str__(self):
        span = self.byte_span()
        span_txt = f"0x{span[0]:x}..0x{span[1]:x}" if span else "no bytes"
        return (f"AW id {self.awid} addr 0x{self.addr:x} beats {self.beats} {span_txt}"
                f" bresp {self.bresp} cycles aw {self.aw_cycle} w {self.w_cycle}"
                f" b {self.b_cycle}")

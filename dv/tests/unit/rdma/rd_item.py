"""One action of a read requester: a byte range to read, an abort pulse, a wait or a delay."""

from pyuvm import uvm_sequence_item

KIND_RANGE = "range"
KIND_ABORT = "abort"
KIND_IDLE = "wait_idle"
KIND_DELAY = "delay"
KIND_WAIT_ERR = "wait_error"


class RdItem(uvm_sequence_item):
    """``kind`` is one of KIND_*. A range has ``addr`` and ``length`` (bytes, at least 1); a
    delay has ``cycles``; an abort with ``held`` is pulsed while a beat is offered and held
    (rsp_ready low); ``label`` names the range in failure messages. The driver stamps
    ``cycle`` when the request is taken (range) or the pulse is driven (abort)."""

    def __init__(self, name, kind, addr=0, length=0, cycles=0, label="", held=False):
        super().__init__(name)
        self.kind = kind
        self.addr = addr
        self.length = length
        self.cycles = cycles
        self.label = label or name
        self.held = held
        self.cycle = None

    def __str__(self):
        if self.kind == KIND_RANGE:
            return f"{self.label}: range {self.addr:#x}+{self.length}"
        return f"{self.label}: {self.kind}"

"""One segment for the match-search lane: its bytes from the first priming byte, P, level."""

from pyuvm import uvm_sequence_item

LEVEL_FAST = 0
LEVEL_DEFAULT = 1


class MlSegItem(uvm_sequence_item):
    """A segment command and its input stream.

    ``buf`` holds the ``P + S`` bytes from the first priming byte; ``prime`` is ``P``;
    ``level`` 0 (fast) or 1 (default). ``gap`` is the chance that the driver leaves the input
    idle before a beat; ``zero_tail`` ends a segment whose length is a multiple of W with an
    extra beat of 0 bytes instead of setting ``last`` on the final full beat. ``label`` names
    the case in failure messages. The driver records the cycles of the command and of each
    accepted beat in ``accept_cycles``.
    """

    def __init__(self, name, buf, prime, level, gap=0.0, zero_tail=False, label=""):
        super().__init__(name)
        self.buf = bytes(buf)
        self.prime = prime
        self.level = level
        self.gap = gap
        self.zero_tail = zero_tail
        self.label = label or name
        self.accept_cycles = []
        self.seg_cycle = None

    def __str__(self):
        lvl = "default" if self.level == LEVEL_DEFAULT else "fast"
        return (f"{self.label}: P={self.prime} S={len(self.buf) - self.prime} level={lvl} "
                f"gap={self.gap} zero_tail={self.zero_tail}")

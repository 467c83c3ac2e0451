"""An address range of host memory that answers with an AXI error response."""

from dataclasses import dataclass, field

RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3


@dataclass
class AmpMemError:
    """Beats whose address lies in ``lo .. hi - 1`` answer ``resp`` (SLVERR 2, DECERR 3).

    ``channel`` is "read" (RRESP) or "write" (BRESP). ``beats`` limits the error to those beat
    indices inside a burst (None: every beat). ``count`` is how many bursts take the error
    (None: no limit); ``hits`` counts the bursts that took it. For each such burst ``cycles``
    holds the cycle (read: AR, write: last W beat), ``ids`` its AXI ID and ``in_flight`` the
    start addresses of the other read bursts in flight when it was answered.
    A write burst that takes an error is not written to memory.
    """

    lo: int
    hi: int
    resp: int = RESP_SLVERR
    channel: str = "read"
    beats: frozenset = None
    count: int = None
    hits: int = 0
    cycles: list = field(default_factory=list)
    ids: list = field(default_factory=list)
    in_flight: list = field(default_factory=list)

    def matches(self, channel: str, addr: int, beat: int, counted: bool = False) -> bool:
        """Whether a beat takes the error; ``counted``: the beat's burst has already been
        counted as a hit (so the count does not stop the rest of the burst)."""
        if channel != self.channel or not self.lo <= addr < self.hi:
            return False
        if self.beats is not None and beat not in self.beats:
            return False
        return counted or self.count is None or self.hits < self.count

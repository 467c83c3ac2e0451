"""An address range of host memory that answers with an AXI error response."""

from dataclasses import dataclass, field

RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3


@dataclass
class AmpMemError:
    """Beats whose address lies in ``lo .. hi - 1`` answer ``resp`` (SLVERR 2, DECERR 3).

    ``channel`` is "read" (RRESP) or "write" (BRESP). ``beats`` limits the error to those beat
    indices inside a burst (None: every beat); ``position`` ("first", "middle": beat
    ``len // 2``, "last") to that beat of each burst. ``skip`` bursts that would take the error
    pass unharmed first (``passed`` counts them: a source read again takes the error on its
    second read with ``skip`` 1). ``count`` is how many bursts take the error (None: no
    limit); ``hits`` counts the bursts that took it. For each such burst ``cycles``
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
    position: str = None
    skip: int = 0
    passed: int = 0
    hits: int = 0
    cycles: list = field(default_factory=list)
    ids: list = field(default_factory=list)
    in_flight: list = field(default_factory=list)

    def matches(self, channel: str, addr: int, beat: int, counted: bool = False,
                burst_len: int = None) -> bool:
        """Whether a beat takes the error; ``counted``: the beat's burst has already been
        counted as a hit (so the count does not stop the rest of the burst). Bursts that
        ``skip`` lets pass are decided by the caller (``pass_burst``)."""
        if not self.selects(channel, addr, beat, burst_len):
            return False
        return counted or self.count is None or self.hits < self.count

    def selects(self, channel: str, addr: int, beat: int, burst_len: int = None) -> bool:
        """Whether a beat lies in the error's range and beat selection."""
        if channel != self.channel or not self.lo <= addr < self.hi:
            return False
        if self.beats is not None and beat not in self.beats:
            return False
        if self.position is not None and burst_len is not None:
            want = {"first": 0, "middle": burst_len // 2, "last": burst_len - 1}[self.position]
            if beat != want:
                return False
        return True

    def pass_burst(self) -> bool:
        """Called once for each burst with a selected beat: True while ``skip`` bursts are
        still to pass."""
        if self.passed < self.skip:
            self.passed += 1
            return True
        return False

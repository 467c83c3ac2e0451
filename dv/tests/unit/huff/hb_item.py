"""One histogram request of a lane to the Huffman table builder."""

from pyuvm import uvm_sequence_item

MODE_NAMES = {2: "dynamic", 3: "auto"}


class HbReq(uvm_sequence_item):
    """316 bin frequencies (read-out order, bin 256 as the token buffer sends it), ``mode``
    (2 dynamic, 3 auto), ``blk_first`` and ``blk_bytes``, for lane ``lane``. ``gap`` is the
    chance that the driver leaves the read-out idle before a beat; ``label`` names the case in
    failure messages; ``gen`` is its reset epoch. The driver records the cycles of the first and
    last accepted beats."""

    def __init__(self, name, lane, freqs, mode, blk_first, blk_bytes, gap=0.0, label="",
                 gen=0):
        super().__init__(name)
        if len(freqs) != 316:
            raise ValueError(f"{len(freqs)} bins")
        self.lane = lane
        self.freqs = list(freqs)
        self.mode = mode
        self.blk_first = int(blk_first)
        self.blk_bytes = blk_bytes
        self.gap = gap
        self.label = label or name
        self.gen = gen  # the reset epoch the request belongs to (hb_epoch)
        self.first_cycle = None
        self.last_cycle = None

    def __str__(self):
        used = sum(1 for f in self.freqs if f)
        return (f"{self.label} (lane {self.lane}, {MODE_NAMES.get(self.mode, self.mode)}, "
                f"blk_first {self.blk_first}, {self.blk_bytes} bytes, {used} bins used, "
                f"{sum(self.freqs[:286])} lit/len and {sum(self.freqs[286:])} distance counts)")

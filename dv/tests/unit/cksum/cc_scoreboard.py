"""Scoreboard of the combine unit: each result against its request's expected values."""

from pyuvm import uvm_subscriber


class CcScoreboard(uvm_subscriber):
    """``expect(item)`` queues the expected result of an item in request order; every result
    the monitor reports must match the oldest queued item's request fields and expected CRC-32
    and Adler-32. ``drop_oldest(item)`` forgets an item whose combine a clear_i cancelled."""

    def build_phase(self):
        self.queue = []
        self.errors = []
        self.checked = 0
        self.cycles = []

    def expect(self, item):
        self.queue.append(item)

    def drop_oldest(self, item):
        """Forgets ``item`` if it is still the oldest expected (its result was not taken)."""
        if self.queue and self.queue[0] is item:
            self.queue.pop(0)

    def write(self, txn):
        fields, crc, adler, t_req, t_res = txn
        if not self.queue:
            self.errors.append(f"result {crc:08x} {adler:08x} with no request expected")
            return
        item = self.queue.pop(0)
        want = (item.crc_a, item.adler_a, item.crc_b, item.adler_b, item.len_b)
        if fields != want:
            self.errors.append(f"{item}: the unit took fields {fields}")
        if (crc, adler) != (item.exp_crc, item.exp_adler):
            self.errors.append(f"{item}: result crc {crc:08x} adler {adler:08x}, expected "
                               f"crc {item.exp_crc:08x} adler {item.exp_adler:08x}")
        self.checked += 1
        self.cycles.append((t_req, t_res))

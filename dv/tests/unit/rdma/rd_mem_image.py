"""Expected memory contents of the read-DMA testbench, written to the AxiRamRead and kept in
Python: the expected data of every range comes from here, never from the design."""

RESP_SLVERR = 2
RESP_DECERR = 3


class RdMemImage:
    """Regions of random bytes, each written to ``ram`` and kept; ``err_beats`` maps a beat
    address (aligned to ``db``) to the RRESP the memory answers for it."""

    def __init__(self, ram, db, rng):
        self.ram = ram
        self.db = db
        self.rng = rng
        self.regions = []
        self.err_beats = {}

    def fill(self, base, size):
        data = self.rng.randbytes(size)
        self.ram.write(base, data)
        self.regions.append((base, data))
        return data

    def read(self, addr, length):
        for base, data in self.regions:
            if base <= addr and addr + length <= base + len(data):
                return data[addr - base:addr - base + length]
        raise KeyError(f"range {addr:#x}+{length} outside every filled region")

    def set_error(self, beat_addr, resp):
        self.err_beats[beat_addr - beat_addr % self.db] = resp

    def first_error(self, addr, length):
        """(input beat index, RRESP) of the first error beat of a range, or None."""
        db = self.db
        first = addr // db
        for k in range(first, (addr + length - 1) // db + 1):
            resp = self.err_beats.get(k * db)
            if resp:
                return k - first, resp
        return None

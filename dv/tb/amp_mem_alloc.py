"""Host-memory layout of the top-level testbench: one region per kind of buffer."""

REGIONS = {
    "ring": 0x40_0000_0000,
    "src": 0x41_0000_0000,
    "dst": 0x42_0000_0000,
    "cmpl": 0x43_0000_0000,
    "msi": 0x44_0000_0000,
    "ctx": 0x45_0000_0000,
    "trace": 0x46_0000_0000,
}
REGION_BYTES = 0x1_0000_0000
GUARD_BYTES = 4096


class AmpMemAlloc:
    """Bump allocator over fixed regions of the 48-bit host address space.

    Every buffer is followed by a guard gap of at least 4 KiB, so a write past a buffer's end
    lands in memory no other buffer owns. ``region_of`` names the region of an address; the
    monitor uses it to tell completion records and MSI writes from data.
    """

    def __init__(self, rng):
        self.rng = rng
        self.next = dict(REGIONS)

    def alloc(self, region: str, size: int, align: int = 64, offset: int = 0) -> int:
        """An address of ``size`` free bytes, ``offset`` bytes past an ``align`` boundary."""
        base = self.next[region]
        base = (base + align - 1) // align * align
        addr = base + offset
        end = addr + max(size, 1)
        gap = GUARD_BYTES + self.rng.randrange(0, GUARD_BYTES, 64)
        self.next[region] = end + gap
        if self.next[region] >= REGIONS[region] + REGION_BYTES:
            raise MemoryError(f"host-memory region {region} is full")
        return addr

    @staticmethod
    def region_of(addr: int):
        for name, base in REGIONS.items():
            if base <= addr < base + REGION_BYTES:
                return name
        return None

"""Read-DMA: one active requester alone holds more than two IDs in flight (the cap is
MO / 2, doc/units/read_dma.rst, "IDs, the ID cap and the guaranteed IDs"), and its rate."""

import pyuvm

from rr_test_rate import BASE, LATENCY, READ_BYTES, RrRateTest

# The rule checked: a requester alone may hold more than this many IDs.
MIN_IDS_ALONE = 2


@pyuvm.test()
class RrOneIdsTest(RrRateTest):
    """The harness of RrRateTest (200-cycle reads, due bursts of different IDs returned in
    random order, at most the configuration's reads in flight). Requester 0 alone reads
    READ_BYTES and takes its data every cycle. Checked: the bytes are the memory's, in order;
    the memory saw more than MIN_IDS_ALONE of the requester's bursts in flight at once, and
    no more than the cap ``MO / 2``. The rate (bytes / cycles from the first request to the
    last beat) and the most bursts in flight are written as a figure (no target)."""

    async def body(self):
        host = self.make_host()
        size = READ_BYTES[self.params.config]
        cycles, got = await self.read_all({0: (BASE, size)})
        if bytes(got[0]) != host.read(BASE, size):
            self.problems.append(f"requester 0 got {len(got[0])} bytes that are not the "
                                 f"memory's {size}")
        most = host.max_reads_in_flight
        cap = self.cfg.max_rd_outstanding // 2
        rate = round(size / cycles, 3)
        self.figures.write(f"rdma_read_one_requester_ids_{self.cfg.name}", rate, "B/cycle",
                           note=f"{size} B in {cycles} cycles, {LATENCY}-cycle reads, one "
                                f"requester alone, {most} bursts in flight at most (cap "
                                f"{cap} of {self.cfg.max_rd_outstanding} IDs)")
        if most <= MIN_IDS_ALONE:
            self.problems.append(f"one requester alone had at most {most} bursts in flight, "
                                 f"not more than {MIN_IDS_ALONE} (cap {cap})")
        if most > cap:
            self.problems.append(f"{most} bursts in flight, above the cap {cap}")
        self.problems += host.violations

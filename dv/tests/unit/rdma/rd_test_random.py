"""Read-DMA test: every requester at once with random byte ranges."""

import pyuvm

from rd_test_base import RdBaseTest


@pyuvm.test()
class RdRandomTest(RdBaseTest):
    """Each requester asks for 14 random ranges (1 byte to 5000 bytes; starts aligned,
    unaligned and just before a 4 KiB boundary), some back to back and some after a pause,
    while the memory answers after 20 to 120 cycles, out of order across IDs with beats of
    different IDs interleaved, with idle R and AR cycles, and every requester drops rsp_ready
    in 20% of cycles. Every beat is checked against the memory image; the memory model checks
    every AR (INCR, at most 8 beats, aligned, inside one 4 KiB page, inside a requested range,
    ID not in flight, bursts in flight within the limit)."""

    def plan(self):
        plans = {}
        for i in range(self.n):
            base = self.fill(i)
            items = []
            for k in range(14):
                if self.rng.random() < 0.2:
                    items.append(self.delay(self.rng.randint(1, 60)))
                items.append(self.random_range(base, label=f"req{i}.{k}"))
            plans[i] = items
        return plans

    def final_checks(self):
        problems = []
        crossing = sum(1 for log in self.env.log for it in log.items
                       if it.length and it.addr // 4096 != (it.addr + it.length - 1) // 4096)
        if crossing == 0:
            problems.append("no range crossed a 4 KiB boundary")
        self.logger.info(f"ranges across a 4 KiB boundary: {crossing}")
        return problems

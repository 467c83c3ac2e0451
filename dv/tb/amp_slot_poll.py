"""Polls QSTATUS.SLOTS of a set of queues: per-queue and class-total maxima."""


class AmpSlotPoll:
    """Reads QSTATUS of each queue in turn. Per-queue maxima come from every read. A class
    total needs one moment's counts, but the reads of a sweep are some cycles apart and a slot
    can move from a queue already read to one read later; so a total is taken only from a
    sweep that equals the sweep before it, queue by queue (nothing moved across the two)."""

    def __init__(self, regs, queues):
        self.regs = regs
        self.queues = list(queues)
        self.queue_max = dict.fromkeys(self.queues, 0)
        self.total_max = 0
        self.stable_sweeps = 0
        self._last = None

    async def sweep(self):
        m = self.regs.map
        counts = []
        for q in self.queues:
            status = await self.regs.read("QSTATUS", q)
            counts.append(m.field("QSTATUS", "SLOTS", status))
        for q, n in zip(self.queues, counts):
            self.queue_max[q] = max(self.queue_max[q], n)
        if counts == self._last:
            self.stable_sweeps += 1
            self.total_max = max(self.total_max, sum(counts))
        self._last = counts

    def __str__(self):
        return (f"QSTATUS.SLOTS max {self.queue_max}, total max {self.total_max} over "
                f"{self.stable_sweeps} stable sweeps")

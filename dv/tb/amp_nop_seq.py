"""Sequence of nop jobs (queue fences and latency probes) over several queues."""

from pyuvm import uvm_sequence

from amp_job import AmpJob


class AmpNopSeq(uvm_sequence):
    """``count`` nops on each of ``queues``, round robin over the queues; ``jobs`` keeps the
    items so that the test can read their expectations and latencies."""

    def __init__(self, name="nop_seq", queues=(0,), count=1, irq=True):
        super().__init__(name)
        self.queues = list(queues)
        self.count = count
        self.irq = irq
        self.jobs = []

    async def body(self):
        for i in range(self.count):
            for q in self.queues:
                job = AmpJob(f"nop_q{q}_{i}", op="nop", queue=q, irq=self.irq)
                self.jobs.append(job)
                await self.start_item(job)
                await self.finish_item(job)

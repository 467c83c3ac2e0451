"""Sequence that posts a list of jobs, each with its doorbell or all doorbells at once."""

from pyuvm import uvm_sequence

from amp_doorbell import AmpDoorbell


class AmpJobSeq(uvm_sequence):
    """Posts ``jobs`` (AmpJob items) in order. With ``together`` every descriptor is written
    first and the doorbells of all queues involved are then rung back to back."""

    def __init__(self, name="job_seq", jobs=(), together=False):
        super().__init__(name)
        self.jobs = list(jobs)
        self.together = together

    async def body(self):
        queues = []
        for job in self.jobs:
            if self.together:
                job.doorbell = False
                if job.queue not in queues:
                    queues.append(job.queue)
            await self.start_item(job)
            await self.finish_item(job)
        if self.together and queues:
            ring = AmpDoorbell("doorbells", queues)
            await self.start_item(ring)
            await self.finish_item(ring)

"""Sequence that programs a set of queues."""

from pyuvm import uvm_sequence

from amp_queue_setup import AmpQueueSetup


class AmpSetupSeq(uvm_sequence):
    """One AmpQueueSetup per queue in ``queues`` (ring of 2**ring_log2 entries, MSI on)."""

    def __init__(self, name="setup_seq", queues=(0,), ring_log2=4, msi=True, prio=None,
                 weight=1):
        super().__init__(name)
        self.queues = list(queues)
        self.ring_log2 = ring_log2
        self.msi = msi
        self.prio = prio or {}
        self.weight = weight

    async def body(self):
        for q in self.queues:
            item = AmpQueueSetup(f"setup_q{q}", queue=q, ring_log2=self.ring_log2,
                                 msi=self.msi, prio=self.prio.get(q, 0), weight=self.weight)
            await self.start_item(item)
            await self.finish_item(item)

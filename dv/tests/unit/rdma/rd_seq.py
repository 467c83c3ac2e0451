"""Sequence that sends a prepared list of RdItem to one requester's driver, in order."""

from pyuvm import uvm_sequence


class RdSeq(uvm_sequence):
    """Sends every item of ``items`` in list order."""

    def __init__(self, name, items):
        super().__init__(name)
        self.items = items

    async def body(self):
        for item in self.items:
            await self.start_item(item)
            await self.finish_item(item)

"""Sequence that sends a prepared list of segments to the lane driver, in order."""

from pyuvm import uvm_sequence


class MlSegSeq(uvm_sequence):
    """Sends every ``MlSegItem`` of ``items`` in list order."""

    def __init__(self, name, items):
        super().__init__(name)
        self.items = items

    async def body(self):
        for item in self.items:
            await self.start_item(item)
            await self.finish_item(item)

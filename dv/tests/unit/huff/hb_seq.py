"""Sequence that sends a prepared list of requests to one lane's driver, in order."""

from pyuvm import uvm_sequence


class HbReqSeq(uvm_sequence):
    """Sends every ``HbReq`` of ``items`` in list order."""

    def __init__(self, name, items):
        super().__init__(name)
        self.items = items

    async def body(self):
        for item in self.items:
            await self.start_item(item)
            await self.finish_item(item)

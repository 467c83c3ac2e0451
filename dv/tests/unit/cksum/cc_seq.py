"""Sequence of the checksum-combine bench: a list of CcItem in order."""

from pyuvm import uvm_sequence


class CcSeq(uvm_sequence):
    def __init__(self, name, items, scoreboard):
        super().__init__(name)
        self.items = items
        self.scoreboard = scoreboard

    async def body(self):
        for item in self.items:
            self.scoreboard.expect(item)
            await self.start_item(item)
            await self.finish_item(item)

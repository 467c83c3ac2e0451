"""Driver of one lane's histogram read-out."""

from cocotb.triggers import RisingEdge
from pyuvm import ConfigDB, uvm_analysis_port, uvm_driver

from unit_clock import cycle


class HbHistDriver(uvm_driver):
    """Sends each request as ceil(316 / K) beats in bin order, ``last`` on the final one,
    holding mode, blk_first and blk_bytes over all beats; before a beat the read-out is left
    idle for a cycle with the item's ``gap`` chance. A beat is taken in a cycle with valid and
    ready. Each item goes to ``ap`` when its first beat is taken (so the scoreboard has it
    before any result can come back), and its first and last beat cycles are recorded. An item
    of an earlier reset epoch is dropped unsent; a reset (rst_ni low at a clock edge) ends the
    item being sent, with valid low."""

    def __init__(self, name, parent, lane):
        super().__init__(name, parent)
        self.lane = lane

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)

    def connect_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.pins = ConfigDB().get(self, "", "PINS")
        self.rng = ConfigDB().get(self, "", "RNG")
        self.epoch = ConfigDB().get(self, "", "EPOCH")

    async def run_phase(self):
        clk = self.dut.clk_i
        pins = self.pins
        lane = self.lane
        pins.set(lane, valid=0, freq=0, last=0, mode=0, first=0, bytes=0)
        while True:
            item = await self.seq_item_port.get_next_item()
            if item.gen == self.epoch.gen:
                await self.send(item)
            pins.set(lane, valid=0, last=0)
            self.seq_item_port.item_done()

    async def send(self, item):
        clk = self.dut.clk_i
        pins = self.pins
        lane = self.lane
        for beat in range(pins.beats):
            while item.gap and self.rng.random() < item.gap:
                pins.set(lane, valid=0)
                await RisingEdge(clk)
            pins.set(lane, valid=1, freq=pins.freq_word(item.freqs, beat),
                     last=int(beat == pins.beats - 1), mode=item.mode,
                     first=item.blk_first, bytes=item.blk_bytes)
            while True:
                await RisingEdge(clk)
                if not int(self.dut.rst_ni.value):
                    return
                if pins.hist_ready(lane):
                    break
            if beat == 0:
                item.first_cycle = cycle()
                self.ap.write(item)
        item.last_cycle = cycle()

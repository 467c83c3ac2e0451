"""Result-port sink and monitor of one lane: drives htab.ready, collects each result."""

from cocotb.triggers import RisingEdge
from pyuvm import ConfigDB, uvm_analysis_port, uvm_component

from ampmodel.huffman import HTAB_CODE, HTAB_HDR, HTAB_INFO
from unit_clock import cycle

FIELDS = {HTAB_INFO: ("kind", "choice", "cost", "last"),
          HTAB_CODE: ("kind", "code_rev", "code_len", "last"),
          HTAB_HDR: ("kind", "hdr_bits", "hdr_nbits", "last")}


class HbHtabMonitor(uvm_component):
    """Each cycle out of reset: takes a beat when htab.valid and htab.ready, then sets ready
    for the next cycle (low with chance ``stall``, ConfigDB "HTAB_STALL", and always low in the
    lane's cycle window of ConfigDB "HTAB_HOLD", if it has one). Nothing is sampled
    before the first cycle with rst_ni low. Checks that a beat's fields of its kind hold while
    valid and not ready and that valid does not fall before ready. A result ends at a beat
    with ``last``; it goes to ``ap`` with its beats, their cycles and the reset epoch; a reset
    drops a result in progress. ``errors`` holds every protocol fault."""

    def __init__(self, name, parent, lane):
        super().__init__(name, parent)
        self.lane = lane

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)
        self.errors = []
        self.results = 0
        self.results_by_gen = {}

    def connect_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.pins = ConfigDB().get(self, "", "PINS")
        self.rng = ConfigDB().get(self, "", "RNG")
        self.stall = ConfigDB().get(self, "", "HTAB_STALL")
        self.epoch = ConfigDB().get(self, "", "EPOCH")
        self.hold = ConfigDB().get(self, "", "HTAB_HOLD").get(self.lane)

    def error(self, text):
        self.errors.append(f"cycle {cycle()}, lane {self.lane}: {text}")

    @staticmethod
    def view(beat):
        """The fields of the beat's kind (an unknown kind keeps all of them)."""
        names = FIELDS.get(beat["kind"], tuple(beat))
        return {n: beat[n] for n in names}

    async def run_phase(self):
        dut = self.dut
        clk = dut.clk_i
        pins = self.pins
        lane = self.lane
        ready = 1
        pins.set(lane, ready=ready)
        beats = []
        cycles = []
        held = None
        seen_reset = False
        while True:
            await RisingEdge(clk)
            if not int(dut.rst_ni.value):
                seen_reset = True
                beats, cycles, held, ready = [], [], None, 1
                pins.set(lane, ready=ready)
                continue
            if not seen_reset:
                continue
            try:
                valid = pins.htab_valid(lane)
                beat = self.view(pins.htab_beat(lane)) if valid else None
            except ValueError:
                self.error("htab valid or payload not 0/1 out of reset")
                valid, beat = 0, None
            if valid and held is not None and beat != held:
                self.error(f"result beat changed while valid and not ready: {held} -> {beat}")
            elif not valid and held is not None:
                self.error("htab.valid fell before htab.ready")
            held = None
            if valid and ready:
                beats.append(beat)
                cycles.append(cycle())
                if beat["last"]:
                    gen = self.epoch.gen
                    self.ap.write({"lane": lane, "beats": beats, "cycles": cycles, "gen": gen})
                    self.results += 1
                    self.results_by_gen[gen] = self.results_by_gen.get(gen, 0) + 1
                    beats, cycles = [], []
            elif valid:
                held = beat
            ready = 0 if (self.stall and self.rng.random() < self.stall) else 1
            if self.hold and self.hold[0] <= cycle() < self.hold[1]:
                ready = 0
            pins.set(lane, ready=ready)

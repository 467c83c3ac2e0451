"""Scoreboard of the builder: each lane's results against the reference model, in order."""

from pyuvm import ConfigDB, uvm_component, uvm_tlm_analysis_fifo

from ampmodel.huffman import HTAB_CODE, HTAB_HDR, HtabLaneModel

MAX_BEATS_REPORTED = 3


def comparable(beat):
    """The fields the interface defines: code_rev only where code_len is not 0, hdr_bits only
    in its low hdr_nbits bits."""
    beat = dict(beat)
    if beat["kind"] == HTAB_CODE:
        beat["code_rev"] = [r if n else None for r, n in zip(beat["code_rev"], beat["code_len"])]
    elif beat["kind"] == HTAB_HDR:
        nbits = beat["hdr_nbits"]
        beat["hdr_bits"] &= (1 << min(nbits, 32)) - 1
    return beat


class HbScoreboard(uvm_component):
    """One expected and one observed FIFO per lane. The expected beats of a request come from
    the model's HtabLaneModel of that lane (which follows the bit position from blk_first and
    the chosen costs), in request order; after a reset under traffic only the results and
    requests of the new epoch are paired, with new lane models (hb_epoch). Compares beat for beat; ``errors`` holds every
    mismatch, ``checked`` counts results compared, ``records`` keeps (request, plan, result)
    for the tests' own checks."""

    def __init__(self, name, parent, lanes):
        super().__init__(name, parent)
        self.lanes = lanes

    def build_phase(self):
        self.exp_fifo = [uvm_tlm_analysis_fifo(f"exp_fifo{i}", self) for i in range(self.lanes)]
        self.act_fifo = [uvm_tlm_analysis_fifo(f"act_fifo{i}", self) for i in range(self.lanes)]
        self.errors = []
        self.checked = 0
        self.checked_by_gen = {}
        self.records = []

    def connect_phase(self):
        self.k = ConfigDB().get(self, "", "K")
        self.epoch = ConfigDB().get(self, "", "EPOCH")
        self.models = [HtabLaneModel(self.k) for _ in range(self.lanes)]
        self.model_gen = [0] * self.lanes

    def compare(self, lane, item, act):
        exp_beats, plan = self.models[lane].request(item.freqs, item.mode, item.blk_first,
                                                    item.blk_bytes)
        got = [comparable(b) for b in act["beats"]]
        want = [comparable(b) for b in exp_beats]
        self.records.append((item, plan, act))
        self.checked += 1
        self.checked_by_gen[item.gen] = self.checked_by_gen.get(item.gen, 0) + 1
        if got == want:
            return
        bad = [i for i in range(min(len(got), len(want))) if got[i] != want[i]]
        text = (f"{item}: {len(got)} beats, expected {len(want)} (choice {plan.choice}, "
                f"costs {plan.costs}, p {plan.p})")
        for i in bad[:MAX_BEATS_REPORTED]:
            text += f"\n  beat {i}: expected {want[i]}, got {got[i]}"
        self.errors.append(text)

    async def run_phase(self):
        import cocotb
        for lane in range(self.lanes):
            cocotb.start_soon(self.lane_loop(lane))

    async def lane_loop(self, lane):
        while True:
            act = await self.act_fifo[lane].get()
            if act["gen"] != self.epoch.gen:
                continue  # completed before the last reset: not compared
            item = await self.exp_fifo[lane].get()
            while item.gen != act["gen"]:
                item = await self.exp_fifo[lane].get()
            if self.model_gen[lane] != item.gen:
                self.models[lane] = HtabLaneModel(self.k)
                self.model_gen[lane] = item.gen
            self.compare(lane, item, act)

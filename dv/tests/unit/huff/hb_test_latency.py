"""Builder test: latency of one request on an idle builder, and the issue interval with all
lanes requesting back to back (figures for the report of make test)."""

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

import hb_cases
import huff_hists as hh
from amp_figures import AmpFigures
from hb_item import HbReq
from hb_seq import HbReqSeq
from hb_test_base import HbBaseTest

BACK_TO_BACK = 6  # requests per lane in the interval measurement
BACK_TO_BACK_FULL = 4  # full-block requests per lane in the second interval measurement


@pyuvm.test()
class HbLatencyTest(HbBaseTest):
    """Phase 1: lane 0 alone, htab.ready high, no read-out gap, one request at a time on an
    idle builder: a block of about 128 used bins (dynamic and auto), and the hard cases (all
    bins used, 15-bit and 7-bit limits, a full token block). Latency is the cycles from the
    first histogram beat taken to the last result beat taken; builder_latency_128 is the
    128-bin block's (dynamic), builder_latency_worst the largest seen. Phase 2: every lane
    sends BACK_TO_BACK 128-bin blocks back to back; builder_issue_interval is the cycles
    between the first and the last result's final beats over the number of results less
    one. Phase 3: the same with BACK_TO_BACK_FULL full token blocks a lane that use every
    bin (all 286 literal/length and all 30 distance symbols); builder_issue_interval_full.
    All results are checked against the model as in every test. The specification gives no
    target for these figures (they feed the compress latency targets)."""

    def cases(self):
        rng = self.rng
        tb = self.cfg.TB
        self.single = [HbReq("b128", 0, hb_cases.block_of_128_symbols(rng), hb_cases.DYN, 1,
                             2500, label="128 bins dynamic"),
                       HbReq("b128a", 0, hb_cases.block_of_128_symbols(rng), hb_cases.AUTO, 1,
                             2500, label="128 bins auto")]
        hard = [(hh.all_equal(1), "all bins used"),
                (hh.fibonacci_litlen(21, tb), "Fibonacci"),
                (hh.random_block(rng, tb, match_share=0.5), "full token block")]
        hard += [(h, label) for h, _, label in hb_cases.corner_hists(rng, tb)
                 if "7 bits" in label]
        for i, (hist, label) in enumerate(hard):
            self.single.append(HbReq(f"hard{i}", 0, hist, hb_cases.DYN, 1,
                                     hh.block_bytes(hist), label=label))
        self.burst = []
        for lane in range(self.lanes):
            for i in range(BACK_TO_BACK):
                self.burst.append(HbReq(f"l{lane}b{i}", lane, hb_cases.block_of_128_symbols(rng),
                                        hb_cases.DYN, int(i == 0), 2500, label="128 bins burst"))
        self.full = []
        for lane in range(self.lanes):
            for i in range(BACK_TO_BACK_FULL):
                hist = hh.all_bins_random(rng, tb)
                self.full.append(HbReq(f"l{lane}f{i}", lane, hist, hb_cases.DYN, int(i == 0),
                                       hh.block_bytes(hist), label="full block burst"))
        return self.single + self.burst + self.full

    async def body(self):
        await self.reset()
        sb = self.env.scoreboard
        for item in self.single:
            want = sb.checked + 1
            await HbReqSeq("one", [item]).start(self.env.seqr[0])
            while sb.checked < want:
                await RisingEdge(self.dut.clk_i)
            for _ in range(4):
                await RisingEdge(self.dut.clk_i)
        tasks = [cocotb.start_soon(HbReqSeq(f"burst{lane}", [i for i in self.burst
                                                              if i.lane == lane])
                                   .start(self.env.seqr[lane]))
                 for lane in range(self.lanes)]
        for task in tasks:
            await task
        while sb.checked < len(self.single) + len(self.burst):
            await RisingEdge(self.dut.clk_i)
        tasks = [cocotb.start_soon(HbReqSeq(f"full{lane}", [i for i in self.full
                                                             if i.lane == lane])
                                   .start(self.env.seqr[lane]))
                 for lane in range(self.lanes)]
        for task in tasks:
            await task
        while sb.checked < len(self.items):
            await RisingEdge(self.dut.clk_i)
        for _ in range(8):
            await RisingEdge(self.dut.clk_i)
        if int(self.dut.busy_o.value):
            raise AssertionError("busy_o still high 8 cycles after the last result")

    def final_checks(self):
        if self.env.scoreboard.errors:
            return ["figures not written: the results differ from the model's"]
        recs = {id(item): act for item, _, act in self.env.scoreboard.records}
        name = self.cfg.name
        lat = []
        for item in self.single:
            act = recs[id(item)]
            cycles = act["cycles"][-1] - item.first_cycle
            lat.append((cycles, item.label))
            self.logger.info(f"latency {cycles} cycles: {item} ({len(act['beats'])} beats)")
        done = sorted(recs[id(i)]["cycles"][-1] for i in self.burst)
        interval = round((done[-1] - done[0]) / (len(done) - 1), 1)
        done_full = sorted(recs[id(i)]["cycles"][-1] for i in self.full)
        interval_full = round((done_full[-1] - done_full[0]) / (len(done_full) - 1), 1)
        figs = AmpFigures(self.params.build)
        note = (f"Huffman table builder unit test, {name} configuration, htab.ready high "
                f"(make test)")
        figs.write(f"builder_latency_128_{name}", lat[0][0], "cycles",
                   note=f"{note}: first histogram beat to last result beat, one 128-bin "
                        f"block on an idle builder")
        worst = max(lat)
        figs.write(f"builder_latency_worst_{name}", worst[0], "cycles",
                   note=f"{note}: largest of {len(lat)} single requests ({worst[1]})")
        figs.write(f"builder_issue_interval_{name}", interval, "cycles",
                   note=f"{note}: {self.lanes} lanes x {BACK_TO_BACK} 128-bin blocks back to "
                        f"back, cycles between results")
        figs.write(f"builder_issue_interval_full_{name}", interval_full, "cycles",
                   note=f"{note}: {self.lanes} lanes x {BACK_TO_BACK_FULL} full token blocks "
                        f"with every bin used, back to back, cycles between results")
        return []

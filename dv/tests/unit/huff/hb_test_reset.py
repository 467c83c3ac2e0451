"""Builder test: reset under traffic, twice, then a checked run."""

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

import hb_cases
from hb_item import HbReq
from hb_seq import HbReqSeq
from hb_test_base import HbBaseTest

RESET_CYCLES = 5


@pyuvm.test()
class HbResetTest(HbBaseTest):
    """Epochs 0 and 1: every lane sends random requests, and rst_ni falls for RESET_CYCLES
    cycles while histograms are being read out and results are in the pipeline and leaving
    (cycle picked at random in the first builder latency or so). Epoch 2: every lane sends
    random requests, all of which must come back equal to the model's from fresh lane models
    (bit positions restart at reset), with no result left over from before the reset and no
    extra result; htab.ready low in 30% of cycles throughout."""

    htab_stall = 0.3

    def make(self, gen, per_lane):
        items = []
        for lane in range(self.lanes):
            reqs = hb_cases.random_requests(self.rng, self.cfg.TB, per_lane)
            for i, (hist, mode, first, nbytes, label) in enumerate(reqs):
                items.append(HbReq(f"e{gen}l{lane}r{i}", lane, hist, mode, first, nbytes,
                                   gap=0.1, label=f"epoch {gen} {label}", gen=gen))
        return items

    def cases(self):
        self.epochs = [self.make(0, 4), self.make(1, 4), self.make(2, 4)]
        return self.epochs[2]

    def cycle_limit(self):
        return super().cycle_limit() + 20000

    async def start_all(self, items):
        return [cocotb.start_soon(HbReqSeq(f"seq{lane}", [i for i in items if i.lane == lane])
                                  .start(self.env.seqr[lane]))
                for lane in range(self.lanes)]

    async def body(self):
        await self.reset()
        dut = self.dut
        sb = self.env.scoreboard
        for gen in (0, 1):
            tasks = await self.start_all(self.epochs[gen])
            await ClockCycles(dut.clk_i, self.rng.randrange(300, 1500))
            self.epoch.gen = gen + 1
            dut.rst_ni.value = 0
            await ClockCycles(dut.clk_i, RESET_CYCLES)
            dut.rst_ni.value = 1
            for task in tasks:  # the drivers drop the rest of the old epoch's requests
                await task
            self.logger.info(f"epoch {gen}: reset after {sum(m.results for m in self.env.monitor)}"
                             f" results in all")
        tasks = await self.start_all(self.epochs[2])
        for task in tasks:
            await task
        while sb.checked_by_gen.get(2, 0) < len(self.epochs[2]):
            await RisingEdge(dut.clk_i)
        for _ in range(8):
            await RisingEdge(dut.clk_i)
        if int(dut.busy_o.value):
            raise AssertionError("busy_o still high 8 cycles after the last result")
        got = sum(m.results_by_gen.get(2, 0) for m in self.env.monitor)
        if got != len(self.epochs[2]):
            raise AssertionError(f"{got} results after the last reset for "
                                 f"{len(self.epochs[2])} requests")

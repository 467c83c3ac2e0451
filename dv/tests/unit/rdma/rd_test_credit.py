"""Read-DMA test: a requester that stops taking its data must not block the others."""

from cocotb.triggers import RisingEdge
import pyuvm

from rd_item import KIND_RANGE, RdItem
from rd_test_base import RdBaseTest
from unit_clock import cycle

STALLED = 1


@pyuvm.test()
class RdCreditTest(RdBaseTest):
    """Requester 1 asks for 24 KiB in 4 KiB ranges (more than its share of the reorder
    buffer) with rsp_ready held low; every other requester asks for random ranges. All of the
    others' ranges must end while requester 1 is still held (within ``others_limit`` cycles);
    then requester 1 is released and must receive all of its data, in order and unchanged."""

    others_limit = 40000

    def plan(self):
        plans = {}
        for i in range(self.n):
            base = self.fill(i, size=0x10000 if i != STALLED else 0x8000)
            if i == STALLED:
                plans[i] = [self.range_at(base + 4096 * k + 5, 4096, f"stalled.{k}")
                            for k in range(6)]
            else:
                plans[i] = [self.random_range(base, label=f"req{i}.{k}") for k in range(12)]
        self.others_ranges = sum(len(v) for k, v in plans.items() if k != STALLED)
        return plans

    @staticmethod
    def range_at(addr, length, label):
        return RdItem(label, KIND_RANGE, addr=addr, length=length)

    async def control(self):
        mon = self.env.monitor
        mon[STALLED].hold = True
        start = cycle()
        self.released = None
        while sum(m.ranges_done for i, m in enumerate(mon) if i != STALLED) < self.others_ranges:
            await RisingEdge(self.dut.clk_i)
            if cycle() - start > self.others_limit:
                break
        self.others_done = sum(m.ranges_done for i, m in enumerate(mon) if i != STALLED)
        self.stalled_beats = len(mon[STALLED].beats)
        self.held_cycles = cycle() - start
        mon[STALLED].hold = False

    def final_checks(self):
        problems = []
        self.logger.info(f"other requesters ended {self.others_done} of {self.others_ranges} "
                         f"ranges in {self.held_cycles} cycles while requester {STALLED} was "
                         f"held")
        if self.others_done < self.others_ranges:
            problems.append(f"with requester {STALLED} held, the others ended only "
                            f"{self.others_done} of {self.others_ranges} ranges in "
                            f"{self.held_cycles} cycles")
        if self.stalled_beats:
            problems.append(f"requester {STALLED} took {self.stalled_beats} beats with "
                            f"rsp_ready low")
        return problems

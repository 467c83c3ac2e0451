"""Read-DMA test: per-requester ID cap and the guaranteed minimum of every requester."""

from cocotb.triggers import RisingEdge
import pyuvm

from rd_item import KIND_RANGE, RdItem
from rd_test_base import REGION_BASE, REGION_STRIDE, RdBaseTest
from unit_clock import cycle

STALLED = (1, 2)
SECOND_START = 600  # cycles: requester 2 asks once requester 1 alone has filled its cap
OTHERS_START = 1200
HOLD_LIMIT = 30000
BURST_BEATS = 8


def id_limits(mo: int, n: int):
    """IdCap = MO / 2 and IdMin = MO / (2 N) bounded to 1 .. 4 (doc/units/read_dma.rst,
    *IDs, the ID cap and the guaranteed IDs*)."""
    return mo // 2, min(4, max(1, mo // (2 * n)))


@pyuvm.test()
class RdIdCapTest(RdBaseTest):
    """Requesters 1 and 2 hold rsp_ready low from the start and ask for IdCap + 8 full bursts
    each (more than the cap); requester 1 asks first and alone, requester 2 after
    ``SECOND_START`` cycles, every other requester after ``OTHERS_START`` cycles for three
    ranges of at least 4 and 4 * IdMin bursts. The memory answers 150 to 200 cycles after
    each AR, so IDs stay busy.

    A held requester takes no beat, so every burst issued for it keeps its ID: its ARs count
    the IDs it holds. Checked (doc/units/read_dma.rst): requester 1 alone reaches exactly
    IdCap IDs (MO / 2) and never more; each held requester stays within IdCap; the two held
    together within MO less the idle requesters' reserve (the page's 44 server, 5 bring-up);
    every other requester has at least IdMin bursts in
    flight at once and ends all its ranges while the two are held; once released, the two
    receive all their data in order (scoreboard)."""

    latency = (150, 200)
    cycle_limit = 60000

    def plan(self):
        self.cap, self.idmin = id_limits(self.cfg.max_rd_outstanding, self.n)
        block = BURST_BEATS * self.db
        held_len = (self.cap + 8) * block  # more bursts than the cap
        other_len = max(4, 4 * self.idmin) * block  # enough bursts to have IdMin in flight
        plans = {}
        for i in range(self.n):
            base = self.fill(i, size=0x10000 if i not in STALLED else 0x8000)
            if i == STALLED[0]:
                plans[i] = [RdItem("held1", KIND_RANGE, addr=base + 3, length=held_len)]
            elif i == STALLED[1]:
                plans[i] = [self.delay(SECOND_START),
                            RdItem("held2", KIND_RANGE, addr=base + 40, length=held_len)]
            else:
                plans[i] = [self.delay(OTHERS_START)] + [
                    RdItem(f"req{i}.{k}", KIND_RANGE, addr=base + 8192 * k + 7 * i,
                           length=other_len) for k in range(3)]
        self.others = [i for i in range(self.n) if i not in STALLED]
        self.others_ranges = 3 * len(self.others)
        return plans

    def owner(self, addr):
        return (addr - REGION_BASE) // REGION_STRIDE

    async def control(self):
        mon = self.env.monitor
        mem = self.env.mem
        for i in STALLED:
            mon[i].hold = True
        start = cycle()
        self.alone_max = None
        self.held_max = dict.fromkeys(STALLED, 0)
        self.pair_max = 0
        self.other_max = dict.fromkeys(self.others, 0)
        issued = dict.fromkeys(range(self.n), 0)
        seen = 0
        while True:
            await RisingEdge(self.dut.clk_i)
            now = cycle() - start
            for _, _, addr, _ in mem.ar_log[seen:]:
                issued[self.owner(addr)] += 1
            seen = len(mem.ar_log)
            for i in STALLED:
                self.held_max[i] = max(self.held_max[i], issued[i])
            self.pair_max = max(self.pair_max, sum(issued[i] for i in STALLED))
            if now == SECOND_START - 10:
                self.alone_max = issued[STALLED[0]]
            flying = dict.fromkeys(range(self.n), 0)
            for burst in mem.in_flight.values():
                flying[self.owner(burst.addr)] += 1
            for i in self.others:
                self.other_max[i] = max(self.other_max[i], flying[i])
            done = sum(mon[i].ranges_done for i in self.others)
            if done >= self.others_ranges or now > HOLD_LIMIT:
                break
        self.others_done = done
        self.held_beats = sum(len(mon[i].beats) for i in STALLED)
        self.held_cycles = cycle() - start
        for i in STALLED:
            mon[i].hold = False

    def final_checks(self):
        problems = []
        mo = self.cfg.max_rd_outstanding
        # The page's rule: the idle requesters' minimums are reserved up to MO - IdCap; two
        # stalled requesters hold at most MO less that reserve, plus one IdMin where the
        # reserve is smaller than the idle minimums (a stalled requester below IdMin takes it
        # from the reserve): 64 - 20 = 44 server, 8 - 4 + 1 = 5 bring-up.
        idle_min = (self.n - 2) * self.idmin
        reserve = min(mo - self.cap, idle_min)
        pair_bound = mo - reserve + (self.idmin if idle_min > mo - self.cap else 0)
        self.logger.info(f"IdCap {self.cap}, IdMin {self.idmin}: requester {STALLED[0]} alone "
                         f"held {self.alone_max} IDs; held IDs at most {self.held_max}, the "
                         f"two together {self.pair_max} (bound {pair_bound}); others' bursts "
                         f"in flight at most {self.other_max}; others ended "
                         f"{self.others_done} of {self.others_ranges} ranges in "
                         f"{self.held_cycles} cycles")
        # Alone, a requester reaches the cap unless the reserve of the idle requesters'
        # minimums, at most MO - IdCap, leaves fewer IDs: IdCap in both configurations.
        alone_bound = min(self.cap, mo - min(mo - self.cap, (self.n - 1) * self.idmin))
        if self.alone_max != alone_bound:
            problems.append(f"requester {STALLED[0]}, held and alone, holds {self.alone_max} "
                            f"IDs; the bound is {alone_bound} (cap {self.cap})")
        for i, held in self.held_max.items():
            if held > self.cap:
                problems.append(f"held requester {i} holds {held} IDs, over the cap "
                                f"{self.cap}")
        if self.pair_max > pair_bound:
            problems.append(f"the two held requesters hold {self.pair_max} IDs, over "
                            f"the page's bound {pair_bound}")
        for i, most in self.other_max.items():
            if most < self.idmin:
                problems.append(f"requester {i} never had {self.idmin} bursts in flight "
                                f"(at most {most}) while {STALLED} were held")
        if self.others_done < self.others_ranges:
            problems.append(f"with {STALLED} held the others ended only {self.others_done} of "
                            f"{self.others_ranges} ranges in {self.held_cycles} cycles")
        if self.held_beats:
            problems.append(f"held requesters took {self.held_beats} beats with rsp_ready low")
        return problems

"""Base of the read-DMA ID-cap tests: requesters held from the start, the others after them."""

from cocotb.triggers import RisingEdge

from rd_item import KIND_RANGE, RdItem
from rd_test_base import REGION_BASE, REGION_STRIDE, RdBaseTest
from unit_clock import cycle

HOLD_LIMIT = 30000  # cycles the held requesters stay held at most
BURST_BEATS = 8
# Opens the problems that a requester held from the start causes to the others' returns.
BLOCKED = "blocked while held: "


def id_limits(mo: int, n: int):
    """IdCap = MO / 2 and IdMin = MO / (2 N) bounded to 1 .. 4 (doc/units/read_dma.rst,
    *IDs, the ID cap and the guaranteed IDs*)."""
    return mo // 2, min(4, max(1, mo // (2 * n)))


class RdIdCapBase(RdBaseTest):
    """Requesters ``stalled`` hold rsp_ready low from the start and each ask, after its cycle
    in ``stalled_start``, for one range of IdCap + 8 full bursts (more than the cap), starting
    unaligned; every other requester asks after ``others_start`` cycles for three ranges of at
    least 4 and 4 * IdMin bursts. The memory answers 150 to 200 cycles after each AR, so IDs
    stay busy. The held requesters are released once the others have ended all their ranges,
    or after ``HOLD_LIMIT`` cycles.

    A held requester takes no beat, so every burst issued for it keeps its ID: its ARs (told
    by address) count the IDs it holds; another requester's IDs in use are at least its bursts
    in flight. Measured while held: the IDs of the first held requester just before anyone
    else asks, each held requester's IDs, the held requesters' IDs together, each other
    requester's most bursts in flight, the most IDs in use (held requesters' IDs and the
    others' bursts in flight) and the others' ranges ended. ``common_checks`` (the page's
    cap) and ``blocking_checks`` (the others' returns while held) compare them; after the
    release the held requesters must end their ranges, with their data checked by the
    scoreboard."""

    stalled = (1,)
    stalled_start = (0,)
    others_start = 1200
    latency = (150, 200)
    cycle_limit = 60000

    def plan(self):
        self.cap, self.idmin = id_limits(self.cfg.max_rd_outstanding, self.n)
        block = BURST_BEATS * self.db
        held_len = (self.cap + 8) * block  # more bursts than the cap
        other_len = max(4, 4 * self.idmin) * block  # enough bursts to have IdMin in flight
        plans = {}
        for i in range(self.n):
            base = self.fill(i, size=0x10000 if i not in self.stalled else 0x8000)
            if i in self.stalled:
                k = self.stalled.index(i)
                items = [self.delay(self.stalled_start[k])] if self.stalled_start[k] else []
                plans[i] = items + [RdItem(f"held{i}", KIND_RANGE, addr=base + 3 + 37 * k,
                                           length=held_len)]
            else:
                plans[i] = [self.delay(self.others_start)] + [
                    RdItem(f"req{i}.{k}", KIND_RANGE, addr=base + 8192 * k + 7 * i,
                           length=other_len) for k in range(3)]
        self.others = [i for i in range(self.n) if i not in self.stalled]
        self.others_ranges = 3 * len(self.others)
        return plans

    def owner(self, addr):
        return (addr - REGION_BASE) // REGION_STRIDE

    async def control(self):
        mon = self.env.monitor
        mem = self.env.mem
        for i in self.stalled:
            mon[i].hold = True
        start = cycle()
        alone_until = min(list(self.stalled_start[1:]) + [self.others_start]) - 10
        self.alone_max = None
        self.held_max = dict.fromkeys(self.stalled, 0)
        self.held_sum_max = 0
        self.in_use_max = 0
        self.other_max = dict.fromkeys(self.others, 0)
        issued = dict.fromkeys(range(self.n), 0)
        seen = 0
        while True:
            await RisingEdge(self.dut.clk_i)
            now = cycle() - start
            for _, _, addr, _ in mem.ar_log[seen:]:
                issued[self.owner(addr)] += 1
            seen = len(mem.ar_log)
            for i in self.stalled:
                self.held_max[i] = max(self.held_max[i], issued[i])
            held_sum = sum(issued[i] for i in self.stalled)
            self.held_sum_max = max(self.held_sum_max, held_sum)
            if now == alone_until:
                self.alone_max = issued[self.stalled[0]]
            flying = dict.fromkeys(range(self.n), 0)
            for burst in mem.in_flight.values():
                flying[self.owner(burst.addr)] += 1
            for i in self.others:
                self.other_max[i] = max(self.other_max[i], flying[i])
            in_use = held_sum + sum(flying[i] for i in self.others)
            self.in_use_max = max(self.in_use_max, in_use)
            done = sum(mon[i].ranges_done for i in self.others)
            if done >= self.others_ranges or now > HOLD_LIMIT:
                break
        self.others_done = done
        self.held_beats = sum(len(mon[i].beats) for i in self.stalled)
        self.held_cycles = cycle() - start
        for i in self.stalled:
            mon[i].hold = False

    def report(self):
        self.logger.info(f"IdCap {self.cap}, IdMin {self.idmin}, held {self.stalled}: "
                         f"requester {self.stalled[0]} alone held {self.alone_max} IDs; held "
                         f"IDs at most {self.held_max}, together {self.held_sum_max}; IDs in "
                         f"use at most {self.in_use_max}; others' bursts in flight at most "
                         f"{self.other_max}; others ended {self.others_done} of "
                         f"{self.others_ranges} ranges in {self.held_cycles} cycles")

    def common_checks(self):
        """The page's cap: a requester alone reaches IdCap IDs; no held requester holds more;
        no more than MO IDs in use; no beat taken while held; every held range ended after
        the release."""
        problems = []
        mo = self.cfg.max_rd_outstanding
        if self.alone_max != self.cap:
            problems.append(f"requester {self.stalled[0]}, held and alone, holds "
                            f"{self.alone_max} IDs; a requester alone reaches the cap "
                            f"{self.cap}")
        for i, held in self.held_max.items():
            if held > self.cap:
                problems.append(f"held requester {i} holds {held} IDs, over the cap "
                                f"{self.cap}")
        if self.in_use_max > mo:
            problems.append(f"{self.in_use_max} IDs in use (held requesters' IDs and the "
                            f"others' bursts in flight), over MO = {mo}")
        if self.held_beats:
            problems.append(f"held requesters took {self.held_beats} beats with rsp_ready low")
        for i in self.stalled:
            if self.env.monitor[i].ranges_done != 1:
                problems.append(f"held requester {i} ended {self.env.monitor[i].ranges_done} "
                                f"of its 1 range after the release")
        return problems

    def blocking_checks(self):
        """The others' returns while the held requesters hold their IDs: each other requester
        has IdMin bursts in flight at once and ends all its ranges."""
        problems = []
        for i, most in self.other_max.items():
            if most < self.idmin:
                problems.append(f"{BLOCKED}requester {i} never had {self.idmin} bursts in "
                                f"flight (at most {most}) while {self.stalled} were held")
        if self.others_done < self.others_ranges:
            problems.append(f"{BLOCKED}with {self.stalled} held the others ended only "
                            f"{self.others_done} of {self.others_ranges} ranges in "
                            f"{self.held_cycles} cycles")
        return problems

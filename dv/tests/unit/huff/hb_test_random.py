"""Builder test: random histograms from all lanes at once, with random back-pressure."""

import pyuvm

import hb_cases
from hb_item import HbReq
from hb_test_base import HbBaseTest


@pyuvm.test()
class HbRandomTest(HbBaseTest):
    """Every lane sends random token-block histograms (dynamic and auto, blk_first at random)
    back to back, with the read-out idle before 20% of beats and htab.ready low in 30% of
    cycles; every result beat must equal the model's, per lane in request order, and every
    auto choice must be the cheapest of the model's three costs."""

    htab_stall = 0.3

    def cases(self):
        per_lane = 6 if self.lanes == 4 else 10
        items = []
        for lane in range(self.lanes):
            reqs = hb_cases.random_requests(self.rng, self.cfg.TB, per_lane)
            for i, (hist, mode, first, nbytes, label) in enumerate(reqs):
                items.append(HbReq(f"l{lane}r{i}", lane, hist, mode, first, nbytes, gap=0.2,
                                   label=label))
        return items

    def final_checks(self):
        problems = []
        for item, plan, _ in self.env.scoreboard.records:
            if item.mode == hb_cases.AUTO and plan.cost != min(plan.costs.values()):
                problems.append(f"{item}: model's auto choice is not the cheapest")
        return problems

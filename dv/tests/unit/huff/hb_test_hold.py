"""Builder test: one lane's result port held off for a long time while every lane sends."""

import pyuvm

import hb_cases
from hb_item import HbReq
from hb_test_base import HbBaseTest

HOLD = (200, 6200)  # cycles with lane 0's htab.ready low


@pyuvm.test()
class HbHoldTest(HbBaseTest):
    """Every lane sends eight random requests back to back while lane 0 takes no result
    beat from cycle 200 to 6200 (its encoder busy); afterwards every result of every lane
    must arrive and equal the model's, and every other lane must have received at least one
    result inside the window (after its first 1,000 cycles): one encoder that holds its result
    port must not stall the dynamic coding of the others, or the lanes' combined compress rate
    would follow the slowest lane."""

    htab_hold = {0: HOLD}

    def cases(self):
        items = []
        for lane in range(self.lanes):
            reqs = hb_cases.random_requests(self.rng, self.cfg.TB, 8)
            for i, (hist, mode, first, nbytes, label) in enumerate(reqs):
                items.append(HbReq(f"l{lane}r{i}", lane, hist, mode, first, nbytes,
                                   label=label))
        return items

    def cycle_limit(self):
        return super().cycle_limit() + HOLD[1]

    def final_checks(self):
        inside = {}
        for item, _, act in self.env.scoreboard.records:
            end = act["cycles"][-1]
            if item.lane and HOLD[0] + 1000 <= end < HOLD[1]:
                inside[item.lane] = inside.get(item.lane, 0) + 1
        self.logger.info(f"results of lanes 1.. completed while lane 0 was held (from cycle "
                         f"{HOLD[0] + 1000} to {HOLD[1]}): {inside}")
        missing = [lane for lane in range(1, self.lanes) if not inside.get(lane)]
        if missing:
            return [f"lanes {missing} got no result while lane 0 held its result port"]
        return []

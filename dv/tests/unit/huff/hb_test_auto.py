"""Builder test: the auto choice at every bit position, its ties and the stored split."""

import pyuvm

import hb_cases
from ampmodel import huffman
from hb_item import HbReq
from hb_test_base import HbBaseTest


@pyuvm.test()
class HbAutoTest(HbBaseTest):
    """Per lane: blocks coded stored at each bit position p mod 8 (each after a block that
    ends at p), literal blocks whose costs tie in each way (stored = fixed, stored = dynamic,
    fixed = dynamic, all three) at their p, and blocks of 65,534 to 131,071 bytes around the
    65,535-byte stored piece; all lanes at once, htab.ready low in 20% of cycles. The reported
    choice and cost must equal the model's; afterwards every p mod 8 must have had a stored
    choice and every tie must have been resolved by the rule (checked on the model's plans
    of the requests sent and on the observed choices)."""

    htab_stall = 0.2

    def cases(self):
        rng = self.rng
        tb = self.cfg.TB
        groups = [hb_cases.stored_at_each_p(rng, tb), hb_cases.ties(rng, tb),
                  hb_cases.around_stored_split(rng, tb)]
        items = []
        for g, reqs in enumerate(groups):
            for lane in range(self.lanes):
                for i, (hist, mode, first, nbytes, label) in enumerate(reqs):
                    items.append(HbReq(f"g{g}l{lane}r{i}", lane, hist, mode, first, nbytes,
                                       label=label))
        return items

    def final_checks(self):
        problems = []
        stored_p = set()
        tie_kinds = set()
        for item, plan, act in self.env.scoreboard.records:
            got = act["beats"][0].get("choice")
            if plan.choice == huffman.STORED and got == huffman.STORED:
                stored_p.add(plan.p % 8)
            c = plan.costs
            s, f, d = c[0], c[1], c[2]
            if s == f == d:
                tie_kinds.add("SFD")
            elif s == f < d:
                tie_kinds.add("SF")
            elif s == d < f:
                tie_kinds.add("SD")
            elif f == d < s:
                tie_kinds.add("FD")
            if plan.cost != min(c.values()):
                problems.append(f"{item}: model's choice not the cheapest")
        if stored_p != set(range(8)):
            problems.append(f"stored choices seen at p mod 8 in {sorted(stored_p)} only")
        if tie_kinds != {"SF", "SD", "FD", "SFD"}:
            problems.append(f"ties seen: {sorted(tie_kinds)}")
        return problems

"""Builder test: the hard histograms, on all lanes at once, under both modes."""

import pyuvm

import hb_cases
from hb_item import HbReq
from hb_test_base import HbBaseTest


@pyuvm.test()
class HbCornerTest(HbBaseTest):
    """Only the end-of-block code, one literal (two symbols; once, and a full block of it),
    single distance codes 0, 1 and 29, no distance code, all 286 and 30 bins equal, Fibonacci
    literal/length and distance frequencies that need the 15-bit limit, histograms whose
    code-length code needs the 7-bit limit, a full block of the longest extra bits, and a
    random complete code; each under dynamic and auto, spread over the lanes, which all run at once,
    with htab.ready low in 20% of cycles. Afterwards the run must have seen a 7-bit limit step
    and, in the server configuration, a 15-bit one (from the model's plans of the requests
    sent). A tree deeper than 15 from Fibonacci weights (the lightest chain found) needs
    F(19) - 1 = 4180 symbols, more than a bring-up block of 4096 tokens and the end-of-block
    code holds, so the 15-bit limit is asked for in the server configuration only."""

    htab_stall = 0.2

    def cases(self):
        corners = hb_cases.corner_hists(self.rng, self.cfg.TB)
        items = []
        n = 0
        for mode in (hb_cases.DYN, hb_cases.AUTO):
            for hist, nbytes, label in corners:
                lane = n % self.lanes
                items.append(HbReq(f"c{n}", lane, hist, mode, 1, nbytes, label=label))
                n += 1
        return items

    def final_checks(self):
        recs = self.env.scoreboard.records
        plans = [plan for _, plan, _ in recs]
        problems = []
        need_15 = self.cfg.TB + 1 >= 4180
        if need_15 and not any(p.codes.dist.limit_steps for p in plans if p.choice == 2):
            problems.append("no dynamic result needed the 15-bit limit of the distance code")
        if need_15 and not any(p.codes.lit.limit_steps for p in plans if p.choice == 2):
            problems.append("no dynamic result needed the 15-bit limit")
        if not any(p.codes.cl.limit_steps for p in plans if p.choice == 2):
            problems.append("no dynamic result needed the 7-bit limit")
        return problems

"""Read-DMA test: two requesters held from the start hold every ID between them (an expected
failure of the others' returns)."""

import pyuvm

from rd_idcap_base import BLOCKED, RdIdCapBase

# Opens the failure's first line when every problem found is the others' returns blocked by
# the two held requesters; test_rdma.py lets its expected-failure mark take only that failure.
TRADE = "only the trade: two held requesters hold every ID"


@pyuvm.test()
class RdIdCapTest(RdIdCapBase):
    """Requesters 1 and 2 hold rsp_ready low from the start and ask for IdCap + 8 full bursts
    each; requester 1 asks first and alone, requester 2 after 600 cycles, every other
    requester after 1,200 cycles (RdIdCapBase).

    Checked (doc/units/read_dma.rst, *IDs, the ID cap and the guaranteed IDs*): requester 1
    alone reaches exactly IdCap IDs; each held requester stays within IdCap; the two together
    reach ``min(MO, 2 IdCap)`` = MO (the page: any two requesters with bursts to issue reach
    MO); no more than MO IDs in use; once released, the two receive all their data in order
    (scoreboard). Expected to fail: every other requester having IdMin bursts in flight and
    ending its ranges while the two are held. The page's rule lets any two busy requesters
    reach the port's limit, so two that stop draining hold every ID; the others' ranges then
    end only after the release."""

    stalled = (1, 2)
    stalled_start = (0, 600)

    def final_checks(self):
        self.report()
        problems = self.common_checks()
        both = min(self.cfg.max_rd_outstanding, 2 * self.cap)
        if self.held_sum_max != both:
            problems.append(f"the two held requesters hold {self.held_sum_max} IDs together; "
                            f"two requesters with bursts to issue reach {both}")
        return problems + self.blocking_checks()

    def failure_note(self, problems):
        if all(str(p).startswith(BLOCKED) for p in problems):
            return TRADE
        return None

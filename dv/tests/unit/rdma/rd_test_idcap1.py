"""Read-DMA test: one requester held from the start keeps at most the ID cap and blocks no
other requester's returns."""

import pyuvm

from rd_idcap_base import RdIdCapBase


@pyuvm.test()
class RdIdCap1Test(RdIdCapBase):
    """Requester 1 holds rsp_ready low from the start and asks, alone, for IdCap + 8 full
    bursts; every other requester asks after 1,200 cycles for three ranges (RdIdCapBase).

    Checked (doc/units/read_dma.rst, *IDs, the ID cap and the guaranteed IDs*, and the
    requirement that credits per requester keep one stalled lane from blocking another
    lane's returns): requester 1 alone reaches exactly IdCap IDs (MO / 2) and never holds
    more; the IDs in use reach MO and never pass it (the held IdCap and the others' bursts in
    flight: requesters that together have MO bursts to issue reach MO); every other requester
    has IdMin bursts in flight at once and ends all its ranges, data checked, while requester
    1 is held; once released, requester 1 receives all its data in order (scoreboard)."""

    stalled = (1,)
    stalled_start = (0,)

    def final_checks(self):
        self.report()
        problems = self.common_checks()
        mo = self.cfg.max_rd_outstanding
        if self.in_use_max < mo:
            problems.append(f"at most {self.in_use_max} IDs in use with requester "
                            f"{self.stalled[0]} held and the others busy; the page's rule "
                            f"reaches MO = {mo}")
        return problems + self.blocking_checks()

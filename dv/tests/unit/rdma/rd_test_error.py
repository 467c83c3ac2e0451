"""Read-DMA test: SLVERR and DECERR on chosen beats while other requesters' reads are in
flight."""

import pyuvm

from rd_item import KIND_ABORT, KIND_IDLE, KIND_RANGE, KIND_WAIT_ERR, RdItem
from rd_mem_image import RESP_DECERR, RESP_SLVERR
from rd_test_base import RdBaseTest

CONTINUE = 1  # errored ranges, then the requester goes on with its next ranges
RESTART = 2  # errored range, then abort, idle and a new job


@pyuvm.test()
class RdErrorTest(RdBaseTest):
    """Requester 1: ranges with an error beat at the first beat (aligned), in a later burst
    (unaligned), and at the last beat of a range across a 4 KiB boundary, each followed by an
    error-free range that must arrive whole. Requester 2 (the errored job): a long range with
    an error beat in its third burst and two more ranges queued behind it; once the error beat
    has arrived it aborts, waits for idle and starts a new job in another region, which must
    arrive whole (no beat of the failed job's bursts still in flight reaches it). All other
    requesters read random ranges meanwhile, and requesters 1 and 2 start only once they are
    busy. The scoreboard checks each error beat (RRESP, last, no bytes) and the beats before
    it; the memory model checks that no ID is reused before its last beat."""

    def err_range(self, addr, length, beat, resp, label):
        db = self.db
        self.image.set_error((addr // db + beat) * db, resp)
        self.expected_errors += 1
        return RdItem(label, KIND_RANGE, addr=addr, length=length)

    def plan(self):
        db = self.db
        self.expected_errors = 0
        plans = {}
        for i in range(self.n):
            if i in (CONTINUE, RESTART):
                continue
            base = self.fill(i)
            plans[i] = [self.random_range(base, label=f"req{i}.{k}") for k in range(16)]
        # Requester CONTINUE
        base = self.fill(CONTINUE)
        items = [self.delay(60)]
        items.append(self.err_range(base + 0x1000, 8 * db * 3, 0, RESP_DECERR, "c.first"))
        items.append(self.random_range(base + 0x8000, size=0x8000, label="c.after_first"))
        items.append(self.err_range(base + 0x3000 + 7, 8 * db * 4, 8 * 2 + 3, RESP_SLVERR,
                                    "c.third_burst"))
        items.append(self.random_range(base + 0x8000, size=0x8000, label="c.after_third"))
        addr = base + 0x6000 - 3 * db - 5
        length = 6 * db + 9
        last_beat = (addr + length - 1) // db - addr // db
        items.append(self.err_range(addr, length, last_beat, RESP_SLVERR, "c.last_4k"))
        items.append(self.random_range(base + 0x8000, size=0x8000, label="c.after_last"))
        plans[CONTINUE] = items
        # Requester RESTART
        base = self.fill(RESTART)
        new_job = self.fill(RESTART, job=1)
        items = [self.delay(80)]
        items.append(self.err_range(base + 0x2000 + 3, 6000, 8 * 2 + 1, RESP_SLVERR, "r.fail"))
        items.append(self.random_range(base + 0x8000, size=0x8000, label="r.queued1"))
        items.append(self.random_range(base + 0x8000, size=0x8000, label="r.queued2"))
        items.append(RdItem("wait_error", KIND_WAIT_ERR))
        items.append(RdItem("abort", KIND_ABORT))
        items.append(RdItem("wait_idle", KIND_IDLE))
        items += [self.random_range(new_job, label=f"r.new{k}") for k in range(6)]
        plans[RESTART] = items
        return plans

    def final_checks(self):
        sb = self.env.scoreboard
        if sb.err_ranges != self.expected_errors:
            return [f"{sb.err_ranges} ranges ended with an error, expected "
                    f"{self.expected_errors}"]
        return []

"""Inflate-lane test: the covering set with gaps in the source and a stalling destination."""

import pyuvm

from inf_cases import covering_streams
from inf_test_base import InfBaseTest


@pyuvm.test()
class InfStallTest(InfBaseTest):
    """Every third stream of covering_streams(), with no source beat in 30% of cycles, a
    40-cycle first-beat latency and dat_ready low in 30% of cycles."""

    src_gap = 0.3
    dst_stall = 0.3
    src_latency = 40

    def jobs(self):
        return covering_streams()[::3]

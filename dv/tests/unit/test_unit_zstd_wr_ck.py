"""Unit harness of the Zstandard write-error checksum unit (amp_zstd_wr_ck) and its checker
(amp_zstd_wr_ck_chk), dv/tests/unit/chk/tb_zstd_wr_ck_fault.sv: random legal jobs (frames of
no content to two burst blocks, ends on and beside burst boundaries, random destination
offsets, acknowledgements before and after a frame's end is placed, a stop of the responses
after which the FIFO fills and drops, a reset inside a job) must end every job with the
checksum of the last frame that ends within the acknowledged bytes (doc/units/inflate_lane.rst,
"Zstandard checksum after a write error") and fire no assertion, with drops seen; each planted
fault must fire its assertion. The build and run are those of test_chk_faults."""

import pytest

import test_chk_faults as chk

HARNESS = "tb_zstd_wr_ck_fault"
chk.HARNESSES[HARNESS] = ("dv/assertions/amp_zstd_wr_ck_chk.sv", (None,),
                          ("rtl/common/amp_fifo_sync.sv", "rtl/inflate/amp_zstd_wr_ck.sv"))

FAULTS = {
    "none": None,
    "grow_after_drop": "AckedStableAfterDrop_A",
    "mid_burst_ack": "CkIsLastAcked_A",
    "ck_unacked": "CkFromAckedFrame_A",
}


@pytest.mark.parametrize("fault", list(FAULTS))
def test_unit_zstd_wr_ck(fault):
    chk.test_chk_fault(HARNESS, None, fault, FAULTS[fault])

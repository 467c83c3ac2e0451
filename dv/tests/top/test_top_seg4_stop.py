"""A queue abort and a read error (SLVERR) while a four-lane compress job has encoded bytes on
every lane and reads in flight (doc/units/segment_scheduler.rst, "Errors and abort" and
"Result"; the requirements' corner case of an abort or AXI error while the job's reads still
return and its IDs are reused), in tc_seg4_stop.py.

Written from the specification and the segment scheduler's page, not from the RTL: the
record's status and error code, consumed against the model's stopped-job value (0), produced
within the capacity and its bytes a valid partial stream of a prefix of the source, nothing
written after the record, the queue going on with a four-lane job checked in full.
"""

import pytest

import amp_sim

STOP_CASES = [pytest.param("abort", {}, id="abort"),
              pytest.param("read_err", {}, id="read_err")]


@pytest.mark.parametrize("case,extra", STOP_CASES)
def test_top_seg4_stop(top_build, case, extra):
    params = dict(extra, config=0, case=case)
    amp_sim.run(top_build(0), "tc_seg4_stop", "TcSeg4Stop", params,
                seed=1751 + len(case), name=f"seg4_stop_{case}_cfg0")

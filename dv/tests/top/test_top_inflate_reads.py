"""Inflate read cap at the top level (doc/units/inflate_lane.rst, "Source reads and their
cap"), sources at a 4 KiB boundary and at an odd offset: every inflate lane busy under
200-cycle reads and write back-pressure, each job's read bursts in flight counted on the AXI
port against the page's cap (tc_inf_reads.TcInfReads).

Server configuration only: in bring-up the page's cap (2 chunks of 512 bytes, 8 bursts of 128
bytes) equals the configuration's 8 reads outstanding on the whole port, so no lane can pass it
on the bus whether it is capped or not, and the test could not fail there
(doc/known_issues.rst)."""

import pytest

import amp_sim


@pytest.mark.parametrize("offset", (0, 37), ids=("aligned", "odd"))
@pytest.mark.parametrize("config", (0,), ids=("cfg0",))
def test_top_inflate_reads(top_build, config, offset):
    amp_sim.run(top_build(config), "tc_inf_reads", "TcInfReads",
                {"config": config, "src_offset": offset}, seed=91 + config + 2 * (offset > 0),
                name=f"inf_reads_{offset}_cfg{config}")

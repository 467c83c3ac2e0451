"""Job path on the AXI4 port: a host memory that holds AWREADY until it has seen W."""

import pytest

import amp_sim


@pytest.mark.parametrize("config", (0, 1))
@pytest.mark.parametrize("hold", ("wvalid", "wlast"))
def test_top_jobpath_aw_hold(top_build, config, hold):
    amp_sim.run(top_build(config), "tc_jp_aw_hold", "TcJpAwHold",
                {"config": config, "hold": hold, "watchdog": 5000}, seed=121 + config,
                name=f"jp_aw_hold_{hold}_cfg{config}")

"""Job path on the AXI4 port: a host memory that holds AWREADY until it has seen W."""

import pytest

import amp_sim


@pytest.mark.parametrize("config", (0, 1))
@pytest.mark.parametrize("hold", ("wvalid", "wlast"))
def test_top_jobpath_aw_hold(top_build, config, hold):
    amp_sim.run(top_build(config), "tc_jp_aw_hold", "TcJpAwHold",
                {"config": config, "hold": hold, "watchdog": 5000}, seed=121 + config,
                name=f"jp_aw_hold_{hold}_cfg{config}")


@pytest.mark.parametrize("config", (0, 1))
def test_top_jobpath_aw_hold_full(top_build, config):
    """AWREADY held until WVALID while write responses take 400 to 500 cycles, so the
    outstanding writes stay at the configuration's limit and W is offered with no room for
    its AW: every job completes (no deadlock; the cycle watchdog ends a stuck run)."""
    amp_sim.run(top_build(config), "tc_jp_aw_hold", "TcJpAwHold",
                {"config": config, "hold": "wvalid", "wr_latency_range": [400, 500],
                 "watchdog": 20000}, seed=125 + config,
                name=f"jp_aw_hold_full_cfg{config}")

"""Register reset values and access types, region by region, in both configurations."""

import pytest

import amp_sim

REGIONS = ("GLOBAL", "CMP", "INF", "QM", "PERF", "TRACE", "DBG")


@pytest.mark.parametrize("config", (0, 1))
@pytest.mark.parametrize("region", REGIONS)
def test_top_regs(top_build, config, region):
    amp_sim.run(top_build(config), "tc_regs", "TcRegs", {"config": config, "region": region},
                seed=11 + config, name=f"regs_{region}_cfg{config}")

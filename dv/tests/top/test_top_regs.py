"""Register reset values and access types, region by region, in both configurations."""

import pytest

import amp_sim

# The debug and performance unit is not built: its regions answer from the map with registers
# that read 0 and drop writes (doc/registers.rst), so their read-write checks fail until it is
# (doc/known_issues.rst).
NOT_BUILT = pytest.mark.xfail(strict=False, reason="debug and performance unit not built")
REGIONS = ("GLOBAL", "CMP", "INF", "QM") + tuple(
    pytest.param(r, marks=NOT_BUILT) for r in ("PERF", "TRACE", "DBG"))


@pytest.mark.parametrize("config", (0, 1))
@pytest.mark.parametrize("region", REGIONS)
def test_top_regs(top_build, config, region):
    amp_sim.run(top_build(config), "tc_regs", "TcRegs", {"config": config, "region": region},
                seed=11 + config, name=f"regs_{region}_cfg{config}")

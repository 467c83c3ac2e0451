"""Reset of either clock domain under register traffic; a write and a read issued together."""

import pytest

import amp_sim


@pytest.mark.parametrize("config", (1, 0))
def test_top_jobpath_reg_reset(top_build, config):
    amp_sim.run(top_build(config), "tc_jp_reg_reset", "TcJpRegReset", {"config": config},
                seed=151 + config, name=f"jp_reg_reset_cfg{config}")


@pytest.mark.parametrize("config", (1, 0))
def test_top_jobpath_reg_pair(top_build, config):
    """A register write and read issued in the same cycle (tc_jp_reg_pair.py)."""
    amp_sim.run(top_build(config), "tc_jp_reg_pair", "TcJpRegPair", {"config": config},
                seed=153 + config, name=f"jp_reg_pair_cfg{config}")

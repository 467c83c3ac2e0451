"""Register accesses at the first register-clock edges after each kind of reset
(tc_jp_reg_first_edge.py)."""

import pytest

import amp_sim


@pytest.mark.parametrize("config", (1, 0))
def test_top_reg_first_edge(top_build, config):
    amp_sim.run(top_build(config), "tc_jp_reg_first_edge", "TcJpRegFirstEdge",
                {"config": config}, seed=171 + config, name=f"reg_first_edge_cfg{config}")

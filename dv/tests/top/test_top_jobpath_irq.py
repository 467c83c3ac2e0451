"""The wired error interrupt against the completion record's write response."""

import pytest

import amp_sim


@pytest.mark.parametrize("config", (0, 1))
def test_top_jobpath_irq_order(top_build, config):
    amp_sim.run(top_build(config), "tc_jp_irq_order", "TcJpIrqOrder", {"config": config},
                seed=131 + config, name=f"jp_irq_order_cfg{config}")

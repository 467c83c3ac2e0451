"""Nop jobs on several queues with the doorbell-to-completion latency, both configurations."""

import pytest

import amp_sim


@pytest.mark.parametrize("config", (0, 1))
@pytest.mark.parametrize("latency", (0, 100))
def test_top_nop(top_build, config, latency):
    amp_sim.run(top_build(config), "tc_nop", "TcNop", {"config": config, "latency": latency},
                seed=21 + config, name=f"nop_cfg{config}_lat{latency}")

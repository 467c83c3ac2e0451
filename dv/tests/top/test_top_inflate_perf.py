"""Inflate rate in output bytes a cycle: one lane, and each lane with both lanes busy."""

import os

import pytest

import amp_sim

# Added to every seed: AMP_SEED_OFFSET=n reruns the same tests on other seeds.
SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))


@pytest.mark.parametrize("config", [pytest.param(c, id=f"cfg{c}") for c in (0, 1)])
def test_top_inflate_perf(top_build, config):
    amp_sim.run(top_build(config), "tc_inf_perf", "TcInfPerf",
                {"config": config, "latency": 200, "wr_latency": 2,
                 "size": 16384 if config == 0 else 8192},
                seed=SEED_OFFSET + 91 + config, name=f"inflate_perf_cfg{config}")

"""A Zstandard far read-back answered SLVERR with more far reads waiting
(tc_zstd_far_err.py)."""

import os

import pytest

import amp_sim

# Added to every seed: AMP_SEED_OFFSET=n reruns the same tests on other seeds.
SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))


@pytest.mark.parametrize("config", (1, 0))
def test_top_zstd_far_err(top_build, config):
    amp_sim.run(top_build(config), "tc_zstd_far_err", "TcZstdFarErr",
                {"config": config, "latency": 10, "wr_latency": 45},
                seed=SEED_OFFSET + 351 + config, name=f"zstd_far_err_cfg{config}")

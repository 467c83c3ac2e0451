"""Queue abort while the aborted job's source reads are still returning."""

import os

import pytest

import amp_sim

# Added to every seed: AMP_SEED_OFFSET=n reruns the same tests on other seeds.
SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))


@pytest.mark.parametrize("config,latency", [pytest.param(c, lat, id=f"cfg{c}-lat{lat}")
                                            for c, lat in ((0, 300), (0, 100), (1, 300))])
def test_top_errors_abort(top_build, config, latency):
    amp_sim.run(top_build(config), "tc_err_abort", "TcErrAbort",
                {"config": config, "latency": latency}, seed=SEED_OFFSET + 71 + config,
                name=f"err_abort_lat{latency}_cfg{config}")

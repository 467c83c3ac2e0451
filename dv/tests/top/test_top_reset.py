"""Reset under traffic: the block recovers and the next jobs complete."""

import os

import pytest

import amp_sim

# Added to every seed: AMP_SEED_OFFSET=n reruns the same tests on other seeds.
SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))


@pytest.mark.parametrize("config,mixed,seed", [
    pytest.param(c, m, s, id=f"cfg{c}-{'mixed' if m else 'inflate'}-seed{s}")
    for c, m, s in ((0, False, 81), (0, True, 82), (1, False, 83))])
def test_top_reset(top_build, config, mixed, seed):
    amp_sim.run(top_build(config), "tc_reset_traffic", "TcResetTraffic",
                {"config": config, "mixed": mixed}, seed=SEED_OFFSET + seed,
                name=f"reset_traffic_{'mixed' if mixed else 'inflate'}_cfg{config}_{seed}")

"""Top-level random soak (tc_soak.TcSoak): a seeded mix of compress, decompress and nop jobs
over every queue under random memory timing, every destination byte checked. A few seeds of
a hundred-odd jobs in make test, longer runs under the ``long`` marker."""

import os

import pytest

import amp_sim

SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))
# (configuration, seed, jobs) of make test.
SHORT = ((1, 501, 120), (1, 502, 120), (0, 503, 60))
# (configuration, seed, jobs) of make test-long.
LONG = ((1, 511, 600), (1, 512, 600), (0, 513, 300))


@pytest.mark.parametrize("config,seed,jobs", [pytest.param(*c, id=f"cfg{c[0]}-s{c[1]}")
                                              for c in SHORT])
def test_top_soak(top_build, config, seed, jobs):
    amp_sim.run(top_build(config), "tc_soak", "TcSoak", {"config": config, "jobs": jobs},
                seed=SEED_OFFSET + seed, name=f"soak_s{seed}_cfg{config}")


@pytest.mark.long
@pytest.mark.parametrize("config,seed,jobs", [pytest.param(*c, id=f"cfg{c[0]}-s{c[1]}")
                                              for c in LONG])
def test_top_soak_long(top_build, config, seed, jobs):
    amp_sim.run(top_build(config), "tc_soak", "TcSoak", {"config": config, "jobs": jobs},
                seed=SEED_OFFSET + seed, name=f"soak_long_s{seed}_cfg{config}")

"""Top-level random soak (tc_soak.TcSoak): a seeded mix of compress, decompress, stateful
chains, gather jobs, nops and aborts over every queue in both classes with weights, under
random memory timing with out-of-order and interleaved read data and back-pressure, every
record, output and destination byte checked. A few seeds of a hundred-odd jobs in make test;
make test-long runs about 2,000 jobs a seed on four seeds (the ``long`` marker)."""

import os

import pytest

import amp_sim

SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))
# (configuration, seed, jobs) of make test.
SHORT = ((1, 501, 120), (1, 502, 120), (0, 503, 60))
# (configuration, seed, jobs) of make test-long.
LONG = ((1, 511, 2000), (1, 512, 2000), (0, 513, 2000), (0, 514, 2000))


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

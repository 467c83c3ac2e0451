"""Stateful decompress cut at every byte (tc_inf_bytes.TcInfBytes): a stored, a fixed and a
dynamic stream of Python's zlib, each fed one source byte a job, two copies at a time so that
each copy's jobs alternate between the two inflate lanes (server); bring-up runs them on its
one lane. make test runs the fixed stream (server); make test-long runs the others in both
configurations."""

import os

import pytest

import amp_sim

SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))
STREAMS = ("stored", "fixed", "dynamic")
SHORT = ((0, "fixed"),)


def _run(top_build, config, name):
    amp_sim.run(top_build(config), "tc_inf_bytes", "TcInfBytes",
                {"config": config, "streams": [name]},
                seed=SEED_OFFSET + 361 + config + 2 * STREAMS.index(name),
                name=f"inf_bytes_{name}_cfg{config}")


@pytest.mark.parametrize("config,name", [pytest.param(c, n, id=f"cfg{c}-{n}")
                                         for c, n in SHORT])
def test_top_inflate_bytes(top_build, config, name):
    _run(top_build, config, name)


@pytest.mark.long
@pytest.mark.parametrize("config,name", [pytest.param(c, n, id=f"cfg{c}-{n}")
                                         for c in (0, 1) for n in STREAMS
                                         if (c, n) not in SHORT])
def test_top_inflate_bytes_long(top_build, config, name):
    _run(top_build, config, name)

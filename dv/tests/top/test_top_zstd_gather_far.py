"""Zstandard gather jobs with a match past the inflate lane's 32 KiB of history, both
configurations, 20-cycle memory (tc_zstd_gather_far.TcZstdGatherFar): the list 100 to 300 bytes
below the destination, or past its end. doc/descriptors.rst, "Zstandard frames": such a match
ends a gather job with ZSTD_HISTORY at the sequence bitstream, before any byte of that sequence
is written; the frames and their layout come from dv/tests/cases/gen_zstd_far.py."""

import os

import pytest

import amp_sim

SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))
PLACES = ("below", "above")


def _params():
    out = []
    for config in (0, 1):
        for place in PLACES:
            out.append(pytest.param(config, place, id=f"cfg{config}-{place}"))
    return out


@pytest.mark.parametrize("config,place", _params())
def test_top_zstd_gather_far(top_build, config, place):
    amp_sim.run(top_build(config), "tc_zstd_gather_far", "TcZstdGatherFar",
                {"config": config, "place": place, "latency": 20},
                seed=SEED_OFFSET + 3001 + config + 2 * PLACES.index(place),
                name=f"zstd_gather_far_{place}_cfg{config}")

"""The match-search lane unit tests on the macro branch of the RAM wrappers: built with
AMP_ASAP7_MACROS, so that the lane's RAMs over 4,096 bits are tiled from the ASAP7 macros and
simulated by their models in dv/models (read-during-write returns an unknown word), in both
configurations, on the seeds of test_match_lane."""

import pytest

import test_match_lane as ml
import unit_sim


@pytest.mark.parametrize("module", ml.MODULES)
@pytest.mark.parametrize("config", (0, 1))
def test_match_lane_macros(config, module):
    unit_sim.build(ml.BENCH, ml.TOP, ml.sources(), config, macros=True)
    unit_sim.run(ml.BENCH, ml.TOP, ml.BENCH_DIR, config, module, ml.SEEDS[config], macros=True)

"""Queue behaviour: several doorbells at once, descriptor errors, out-of-order finish."""

import pytest

import amp_sim

TESTS = {"doorbells": ("tc_doorbells", "TcDoorbells"),
         "desc_errors": ("tc_desc_errors", "TcDescErrors"),
         "out_of_order": ("tc_out_of_order", "TcOutOfOrder")}


@pytest.mark.parametrize("config", (0, 1))
@pytest.mark.parametrize("name", tuple(TESTS))
def test_top_queues(top_build, config, name):
    module, cls = TESTS[name]
    amp_sim.run(top_build(config), module, cls, {"config": config}, seed=31 + config,
                name=f"{name}_cfg{config}")

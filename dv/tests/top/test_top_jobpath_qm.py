"""Queue manager at the top level: weights, priority, per-queue cap, nop fence, drain, ring
wrap, QHEAD reads during fetches."""

import pytest

import amp_sim

TESTS = {"weights": ("tc_jp_qm_weights", "TcJpQmWeights"),
         "prio": ("tc_jp_qm_prio", "TcJpQmPrio"),
         "cap": ("tc_jp_qm_cap", "TcJpQmCap"),
         "fence": ("tc_jp_qm_fence", "TcJpQmFence"),
         "drain": ("tc_jp_qm_drain", "TcJpQmDrain"),
         "ring_wrap": ("tc_jp_ring_wrap", "TcJpRingWrap"),
         "head_poll": ("tc_jp_qm_head_poll", "TcJpQmHeadPoll")}
CASES = [pytest.param(c, n, id=f"{c}-{n}") for c in (1, 0) for n in TESTS]


@pytest.mark.parametrize("config,name", CASES)
def test_top_jobpath_qm(top_build, config, name):
    module, cls = TESTS[name]
    amp_sim.run(top_build(config), module, cls, {"config": config}, seed=141 + config,
                name=f"jp_{name}_cfg{config}")

"""Queue manager at the top level: weights, priority, per-queue cap, nop fence, drain, ring
wrap."""

import pytest

import amp_sim

# Failures of the documented behaviour, listed in doc/known_issues.rst.
PRIO_XFAIL = pytest.mark.xfail(strict=False, reason=(
    "a class-1 job waits for the engine's running class-0 job and for the class-0 job "
    "already in the path's request register: about two class-0 job times, not one"))
FENCE_XFAIL = pytest.mark.xfail(strict=False, reason=(
    "a job behind a nop reads its source a few cycles before the AW of the nop's record "
    "(after the earlier jobs' records)"))

TESTS = {"weights": ("tc_jp_qm_weights", "TcJpQmWeights", ()),
         "prio": ("tc_jp_qm_prio", "TcJpQmPrio", (PRIO_XFAIL,)),
         "cap": ("tc_jp_qm_cap", "TcJpQmCap", ()),
         "fence": ("tc_jp_qm_fence", "TcJpQmFence", (FENCE_XFAIL,)),
         "drain": ("tc_jp_qm_drain", "TcJpQmDrain", ()),
         "ring_wrap": ("tc_jp_ring_wrap", "TcJpRingWrap", ())}


@pytest.mark.parametrize("name", [pytest.param(n, marks=TESTS[n][2], id=n) for n in TESTS])
@pytest.mark.parametrize("config", (1, 0))
def test_top_jobpath_qm(top_build, config, name):
    module, cls, _ = TESTS[name]
    amp_sim.run(top_build(config), module, cls, {"config": config}, seed=141 + config,
                name=f"jp_{name}_cfg{config}")

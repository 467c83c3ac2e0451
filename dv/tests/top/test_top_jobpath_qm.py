"""Queue manager at the top level: weights, priority, per-queue cap, nop fence, drain, ring
wrap."""

import pytest

import amp_sim

# Failures of the documented behaviour, listed in doc/known_issues.rst.
WEIGHTS_XFAIL = pytest.mark.xfail(strict=False, reason=(
    "dispatch runs about 1:2:2, not 1:2:4: the weight-1 queue keeps 8 cache slots, so the "
    "weight-4 queue has about 2 descriptors to dispatch in a round"))
PRIO_XFAIL = pytest.mark.xfail(strict=False, reason=(
    "with one inflate lane a class-1 job waits for the running class-0 job and for the "
    "class-0 job already in the path's request register: two class-0 job times, not one"))
FENCE_XFAIL = pytest.mark.xfail(strict=False, reason=(
    "a job behind a nop reads its source a few cycles before the AW of the nop's record "
    "(after the earlier jobs' records)"))

TESTS = {"weights": ("tc_jp_qm_weights", "TcJpQmWeights"),
         "prio": ("tc_jp_qm_prio", "TcJpQmPrio"),
         "cap": ("tc_jp_qm_cap", "TcJpQmCap"),
         "fence": ("tc_jp_qm_fence", "TcJpQmFence"),
         "drain": ("tc_jp_qm_drain", "TcJpQmDrain"),
         "ring_wrap": ("tc_jp_ring_wrap", "TcJpRingWrap")}
MARKS = {(0, "weights"): WEIGHTS_XFAIL, (1, "weights"): WEIGHTS_XFAIL,
         (1, "prio"): PRIO_XFAIL,
         (0, "fence"): FENCE_XFAIL, (1, "fence"): FENCE_XFAIL}
CASES = [pytest.param(c, n, marks=[MARKS[(c, n)]] if (c, n) in MARKS else [],
                      id=f"{c}-{n}") for c in (1, 0) for n in TESTS]


@pytest.mark.parametrize("config,name", CASES)
def test_top_jobpath_qm(top_build, config, name):
    module, cls = TESTS[name]
    amp_sim.run(top_build(config), module, cls, {"config": config}, seed=141 + config,
                name=f"jp_{name}_cfg{config}")

"""Queue manager: a completion-record write error faults the queue, and the faulted queue
dispatches nothing more, also behind a nop whose record write failed (tc_qm_fault)."""

import os

import pytest

import amp_sim

SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))
# Expected failures of this tree (doc/known_issues.rst); the marks go when the queue
# manager's fault and fence changes are merged.
XFAIL = {
    "nop": "a nop whose record write fails releases its fence: the faulted queue dispatches "
           "the job behind it once the inflate lane is free",
    "job": "a faulted queue still dispatches the job waiting in the descriptor cache once the "
           "inflate lane is free",
}
CASES = tuple(XFAIL)


@pytest.mark.parametrize("case", [pytest.param(c, marks=pytest.mark.xfail(
    strict=True, reason=XFAIL[c])) for c in CASES])
def test_top_qm_fault_holds(top_build, case):
    """Bring-up: its one inflate lane keeps the held decompress job in the cache."""
    amp_sim.run(top_build(1), "tc_qm_fault", "TcQmFault", {"config": 1, "case": case},
                seed=SEED_OFFSET + 451 + CASES.index(case), name=f"qm_fault_{case}_cfg1")

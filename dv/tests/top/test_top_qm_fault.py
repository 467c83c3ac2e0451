"""Queue manager: a completion-record write error faults the queue, and the faulted queue
dispatches nothing more, also behind a nop whose record write failed (tc_qm_fault)."""

import os

import pytest

import amp_sim

SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))
CASES = ("nop", "job")


@pytest.mark.parametrize("case", CASES)
def test_top_qm_fault_holds(top_build, case):
    """Bring-up: its one inflate lane keeps the held decompress job in the cache."""
    amp_sim.run(top_build(1), "tc_qm_fault", "TcQmFault", {"config": 1, "case": case},
                seed=SEED_OFFSET + 451 + CASES.index(case), name=f"qm_fault_{case}_cfg1")

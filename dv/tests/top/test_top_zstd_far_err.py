"""A Zstandard far read-back answered SLVERR with more far reads waiting
(tc_zstd_far_err.py)."""

import json
import os

import pytest

import amp_sim

# Added to every seed: AMP_SEED_OFFSET=n reruns the same tests on other seeds.
SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))


class FailedJobWrong(AssertionError):
    """The job that took the SLVERR was answered wrongly, or the test stopped before its
    checks."""


@pytest.mark.parametrize("config", (1, 0))
def test_top_zstd_far_err(top_build, config):
    label = f"zstd_far_err_cfg{config}"
    result = amp_sim.build_root() / "zstd_far_err" / f"{label}.json"
    result.parent.mkdir(parents=True, exist_ok=True)
    if result.exists():
        result.unlink()
    try:
        amp_sim.run(top_build(config), "tc_zstd_far_err", "TcZstdFarErr",
                    {"config": config, "latency": 10, "wr_latency": 45,
                     "result_file": str(result)}, seed=SEED_OFFSET + 351 + config, name=label)
    finally:
        if not result.is_file() or json.loads(result.read_text()).get("failed_job") != "ok":
            raise FailedJobWrong(f"{label}: the failed job's checks did not pass (log in the "
                                 f"run folder)")

"""Zstandard decompress jobs with one failed destination write burst at the corners of the
"First error" rule (doc/descriptors.rst; doc/units/inflate_lane.rst, "Zstandard checksum
after a write error"): X = 0, a first burst of one byte, empty and skippable frames at X,
several frames in one burst, fast and slow write responses, responses late enough that the
write credits run out with many bursts of frame ends awaiting them, and jobs back to back on
one lane (tc_zstd_wr_err_corners.TcZstdWrErrCorners), both configurations; the server's
late-response case runs under make test-long."""

import os

import pytest

import amp_sim

SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))
CASES = ("x0", "first1", "empty_at_x", "one_burst", "before_x", "fast", "deep", "b2b")


# The server's deep case (32 writes awaiting responses 16 * MW * B cycles late) runs under make
# test-long; its bring-up case runs in make test.
LONG = {(0, "deep")}


@pytest.mark.parametrize("config,case", [
    pytest.param(c, k, id=f"cfg{c}-{k}", marks=[pytest.mark.long] if (c, k) in LONG else [])
    for c in (0, 1) for k in CASES])
def test_top_zstd_wr_err_corners(top_build, config, case):
    amp_sim.run(top_build(config), "tc_zstd_wr_err_corners", "TcZstdWrErrCorners",
                {"config": config, "case": case},
                seed=SEED_OFFSET + 5101 + config + 2 * CASES.index(case),
                name=f"zstd_wr_err_corners_{case}_cfg{config}")

"""Zstandard decompress of 12 to 30 small frames whose second, third or fourth destination
write burst is answered SLVERR, reads 10 cycles, write responses 200 to 650 cycles after the
last W beat (500 in the "resp500" cases; tc_zstd_frames_wr_err.TcZstdFramesWrErr), both
configurations: WR_SLVERR, produced the failed burst's first byte X, the checksum of the last
frame that ends within X bytes (doc/descriptors.rst, "First error" and "Zstandard frames");
the queue continues."""

import os

import pytest

import amp_sim

SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))
CASES = ("resp500", "burst2", "burst3", "burst4")


@pytest.mark.parametrize("config,case", [pytest.param(c, k, id=f"cfg{c}-{k}")
                                         for c in (0, 1) for k in CASES])
def test_top_zstd_frames_wr_err(top_build, config, case):
    amp_sim.run(top_build(config), "tc_zstd_frames_wr_err", "TcZstdFramesWrErr",
                {"config": config, "case": case},
                seed=SEED_OFFSET + 3901 + config + 2 * CASES.index(case),
                name=f"zstd_frames_wr_err_{case}_cfg{config}")

"""Zstandard decompress of 150 to 450 frames of 1 to 40 bytes (raw, RLE and compressed blocks,
with and without the content checksum, skippable frames between some), so that nearly every
destination write burst holds frame ends, write responses 600 to 1,500 cycles after the last W
beat or, in the cases that hold the configuration's limit of writes awaiting B ("late" and
"last"), 50,000 (server) or 6,000 (bring-up) for the job's bursts, and the first, the second
(the unaligned head), a late (20th server, 30th bring-up: a frame ends at its first byte, in
bring-up followed by an empty frame) or the last destination burst answered SLVERR
(tc_zstd_frames_wr_stress.TcZstdFramesWrStress), both configurations: WR_SLVERR, produced the
failed burst's first byte X, the checksum of the last frame that ends within X bytes
(doc/descriptors.rst, "First error" and "Zstandard frames"); the queue continues."""

import os

import pytest

import amp_sim

SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))
CASES = ("first", "head", "late", "last")


@pytest.mark.parametrize("config,case", [pytest.param(c, k, id=f"cfg{c}-{k}")
                                         for c in (0, 1) for k in CASES])
def test_top_zstd_frames_wr_stress(top_build, config, case):
    amp_sim.run(top_build(config), "tc_zstd_frames_wr_stress", "TcZstdFramesWrStress",
                {"config": config, "case": case},
                seed=SEED_OFFSET + 4101 + config + 2 * CASES.index(case),
                name=f"zstd_frames_wr_stress_{case}_cfg{config}")

"""Destination write bursts answered SLVERR or DECERR (tc_err_dst_writes.TcErrDstWrites), both
configurations, 20-cycle memory: decompress of clean zlib, gzip and Zstandard streams and of
streams that fail later in the source (a wrong check value, a bit flipped late, a second
Zstandard frame with a bad magic number), and compress on one lane in every format and coding,
with the failed write at the first, the second and a later burst. The record must carry
WR_SLVERR or WR_DECERR, produced up to the failed write's first byte, those bytes and their
checksum (doc/descriptors.rst; doc/integration.rst, "Memory traffic"); the queue then
continues."""

import os

import pytest

import amp_sim

SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))
GROUPS = ("zlib6k", "inf_zlib", "inf_gzip", "inf_zstd", "cmp_raw", "cmp_zlib", "cmp_gzip")


@pytest.mark.parametrize("config,group", [pytest.param(c, g, id=f"cfg{c}-{g}")
                                          for c in (0, 1) for g in GROUPS])
def test_top_err_dst_writes(top_build, config, group):
    amp_sim.run(top_build(config), "tc_err_dst_writes", "TcErrDstWrites",
                {"config": config, "group": group, "latency": 20},
                seed=SEED_OFFSET + 3101 + config + 2 * GROUPS.index(group),
                name=f"err_dst_writes_{group}_cfg{config}")

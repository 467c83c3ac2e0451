"""LZ4 block jobs (format 4) with a gather list, both configurations
(tc_lz4_gather.TcLz4Gather): matches at offsets 32768 (decoded) and 32769 (past the lane's
32 KiB history: LZ4_HISTORY at the offset field, before any byte of the match is written), an
offset past the output (LZ4_OFFSET) and a block of lz4.block in five elements.
Expected records and output from the reference model. An expected failure while the build
lacks LZ4 (lz4_top)."""

import os

import pytest

import lz4_top

SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))


@lz4_top.xfail_unbuilt
@pytest.mark.parametrize("config", (0, 1), ids=("cfg0", "cfg1"))
def test_top_lz4_gather(top_build, config):
    lz4_top.run(top_build, config, "tc_lz4_gather", "TcLz4Gather", {"latency": 20},
                seed=SEED_OFFSET + 431 + config, name=f"lz4_gather_cfg{config}")

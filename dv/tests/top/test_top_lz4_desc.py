"""Descriptor checks of format 4 (LZ4 blocks), both configurations (tc_lz4_desc.TcLz4Desc):
compress and stateful LZ4 jobs complete with UNSUPPORTED, a format above 4 with BAD_FORMAT,
and the queue goes on with good LZ4 jobs. An expected failure while the build lacks LZ4
(lz4_top): the build then answers format 4 with BAD_FORMAT."""

import os

import pytest

import lz4_top

SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))


@lz4_top.xfail_unbuilt
@pytest.mark.parametrize("config", (0, 1), ids=("cfg0", "cfg1"))
def test_top_lz4_desc(top_build, config):
    lz4_top.run(top_build, config, "tc_lz4_desc", "TcLz4Desc", {},
                seed=SEED_OFFSET + 441 + config, name=f"lz4_desc_cfg{config}")

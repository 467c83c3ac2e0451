"""LZ4 block jobs (format 4) whose destination write burst or source read is answered SLVERR
or DECERR, both configurations (tc_lz4_axi_err.TcLz4AxiErr): the record follows "First
error" (doc/descriptors.rst), from the reference model (ampmodel.lz4.after_write_error) for a
write error, under the partial-job rules for a read error; the queue continues with a good
job. An expected failure while the build lacks LZ4 (lz4_top)."""

import os

import pytest

import lz4_top

SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))


@lz4_top.xfail_unbuilt
@pytest.mark.parametrize("config", (0, 1), ids=("cfg0", "cfg1"))
def test_top_lz4_axi_err(top_build, config):
    lz4_top.run(top_build, config, "tc_lz4_axi_err", "TcLz4AxiErr", {},
                seed=SEED_OFFSET + 421 + config, name=f"lz4_axi_err_cfg{config}")

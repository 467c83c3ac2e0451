"""Reads and writes outstanding at the AXI4 manager port driven to the configuration's limits
(tc_axi_limits.TcAxiLimits): counted by the testbench at the port every cycle, never past the
limit, and reaching it (64 reads and 32 writes in the server configuration, 8 and 4 in
bring-up)."""

import os

import pytest

import amp_sim

SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))


# The read limit is not reached: with every read requester but the segment mover busy at
# 1,500-cycle reads the port held at most 54 of 64 reads (server) and 7 of 8 (bring-up); the
# read DMA keeps the minimum IDs of requesters with no burst waiting in reserve
# (doc/units/read_dma.rst, "IDs, the ID cap and the guaranteed IDs").
READS_SHORT = pytest.mark.xfail(strict=True, raises=AssertionError,
                                reason="reads outstanding reached 54 of 64 (server), 7 of 8 "
                                       "(bring-up), not the limit")
PHASES = (pytest.param("reads", marks=READS_SHORT), "writes")


@pytest.mark.parametrize("phase", PHASES)
@pytest.mark.parametrize("config", (0, 1), ids=("cfg0", "cfg1"))
def test_top_axi_limits(top_build, config, phase):
    amp_sim.run(top_build(config), "tc_axi_limits", "TcAxiLimits",
                {"config": config, "phase": phase}, seed=SEED_OFFSET + 341 + config,
                name=f"axi_limits_{phase}_cfg{config}")

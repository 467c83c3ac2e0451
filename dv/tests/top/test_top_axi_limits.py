"""Reads and writes outstanding at the AXI4 manager port driven to the configuration's limits
(tc_axi_limits.TcAxiLimits): counted by the testbench at the port every cycle, never past the
limit, and reaching it (64 reads and 32 writes in the server configuration, 8 and 4 in
bring-up): with every requester busy, and with only a few of them busy (the limits are the
port's, reached by whichever requesters have that many bursts to issue)."""

import os

import pytest

import amp_sim

SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))
PHASES = ("reads", "writes")


@pytest.mark.parametrize("phase", PHASES)
@pytest.mark.parametrize("config", (0, 1), ids=("cfg0", "cfg1"))
def test_top_axi_limits(top_build, config, phase):
    amp_sim.run(top_build(config), "tc_axi_limits", "TcAxiLimits",
                {"config": config, "phase": phase}, seed=SEED_OFFSET + 341 + config,
                name=f"axi_limits_{phase}_cfg{config}")


# Compression lanes busy beside the inflate lanes in the subset run: with the inflate lanes
# they have more bursts to issue than the read limit (the read DMA caps a requester at half
# the IDs; an inflate lane reads at most its read cap ahead), and half the compression lanes
# stay idle.
SUBSET_CMP_LANES = {0: 2, 1: 1}


@pytest.mark.parametrize("config", (0, 1), ids=("cfg0", "cfg1"))
def test_top_axi_limits_subset(top_build, config):
    """Only the inflate lanes and two compression lanes (bring-up: the inflate lane and one
    compression lane) busy, on stored-block jobs that read their source as fast as it
    returns, 1,000-cycle reads and write responses: the reads in flight reach 64 (8) and the
    writes 32 (4), never more; every output equals the model's."""
    amp_sim.run(top_build(config), "tc_axi_limits", "TcAxiLimits",
                {"config": config, "phase": "subset", "cmp_lanes": SUBSET_CMP_LANES[config]},
                seed=SEED_OFFSET + 345 + config, name=f"axi_limits_subset_cfg{config}")

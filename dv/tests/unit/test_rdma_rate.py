"""Read-DMA rate figure against the testbench host memory, both configurations."""

from pathlib import Path

import pytest

import test_rdma
import unit_sim

BENCH_DIR = Path(__file__).resolve().parent / "rdma_rate"
SEEDS = {0: 43, 1: 44}


@pytest.mark.parametrize("config", (0, 1))
def test_rdma_rate(config):
    unit_sim.build(test_rdma.BENCH, test_rdma.TOP, test_rdma.sources(), config)
    unit_sim.run(test_rdma.BENCH, test_rdma.TOP, BENCH_DIR, config, "rr_test_rate",
                 SEEDS[config])


def test_rdma_one_requester_ids():
    """Bring-up: one requester alone holds more than two IDs (rr_test_one_ids). The server
    configuration's one-requester read is test_rdma_rate's (32 IDs seen in flight)."""
    unit_sim.build(test_rdma.BENCH, test_rdma.TOP, test_rdma.sources(), 1)
    unit_sim.run(test_rdma.BENCH, test_rdma.TOP, BENCH_DIR, 1, "rr_test_one_ids",
                 SEEDS[1] + 10)

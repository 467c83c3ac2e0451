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

"""Unit tests of the read DMA (amp_rdma) in both configurations."""

from pathlib import Path

import pytest

import unit_sim

BENCH = "rdma"
TOP = "tb_rdma"
BENCH_DIR = Path(__file__).resolve().parent / BENCH
MODULES = ("rd_test_random", "rd_test_credit", "rd_test_error", "rd_test_abort",
           "rd_test_abort_held", "rd_test_idcap")
SEEDS = {0: 41, 1: 42}


def sources():
    r = unit_sim.REPO
    return ([r / "rtl/pkg/amp_cfg_pkg.sv", r / "rtl/pkg/amp_pkg.sv"]
            + [r / f"rtl/if/{n}.sv" for n in ("amp_rd_if", "amp_axi_rd_if")]
            + unit_sim.file_list("rtl/common/amp_common.f")
            + sorted((r / "rtl/rdma").glob("*.sv"))
            + unit_sim.file_list("dv/assertions/amp_common_chk.f")
            + unit_sim.unit_checkers(("amp_rdma", "amp_rd_if_chk", "amp_axi4_mgr_chk"))
            + [BENCH_DIR / f"{TOP}.sv"])


@pytest.mark.parametrize("module", MODULES)
@pytest.mark.parametrize("config", (0, 1))
def test_rdma(config, module):
    unit_sim.build(BENCH, TOP, sources(), config)
    unit_sim.run(BENCH, TOP, BENCH_DIR, config, module, SEEDS[config])

"""Unit tests of the read DMA (amp_rdma) in both configurations."""

from pathlib import Path

import pytest

import unit_sim

BENCH = "rdma"
TOP = "tb_rdma"
BENCH_DIR = Path(__file__).resolve().parent / BENCH
SEEDS = {0: 41, 1: 42}
# The note rd_test_idcap puts in its failure's first line when every problem it found is the
# others' returns blocked by its two held requesters (its TRADE).
IDCAP_TRADE = "only the trade: two held requesters hold every ID"
TWO_STALLED = pytest.mark.xfail(
    strict=True, raises=AssertionError,
    reason="two stalled requesters may hold every ID (IdCap each) under the ID rule that lets "
           "any two busy requesters reach the port's MO reads in flight: the others' ranges "
           "end only after the release")
MODULES = ("rd_test_random", "rd_test_credit", "rd_test_error", "rd_test_abort",
           "rd_test_abort_held", "rd_test_idcap1",
           pytest.param("rd_test_idcap", marks=TWO_STALLED))
EXPECTED_NOTES = {"rd_test_idcap": IDCAP_TRADE}


class UnexpectedFailure(Exception):
    """A failure of a module with an expected-failure mark other than the one it names."""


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
    try:
        unit_sim.run(BENCH, TOP, BENCH_DIR, config, module, SEEDS[config])
    except AssertionError as exc:
        note = EXPECTED_NOTES.get(module)
        if note is not None and f"({note})" not in str(exc):
            raise UnexpectedFailure(str(exc)) from None
        raise

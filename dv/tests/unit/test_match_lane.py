"""Unit tests of the match-search lane (amp_match_lane) in both configurations."""

from pathlib import Path

import pytest

import unit_sim

BENCH = "match_lane"
TOP = "tb_match_lane"
BENCH_DIR = Path(__file__).resolve().parent / BENCH
MODULES = ("ml_test_mix", "ml_test_corner", "ml_test_stall", "ml_test_throughput",
           "ml_test_rules")
SEEDS = {0: 11, 1: 12}


def sources():
    r = unit_sim.REPO
    return ([r / "rtl/pkg/amp_cfg_pkg.sv", r / "rtl/pkg/amp_pkg.sv"]
            + [r / f"rtl/if/{n}.sv" for n in ("amp_seg_if", "amp_strm_if", "amp_tok_if",
                                                 "amp_dbg_win_if")]
            + unit_sim.file_list("rtl/common/amp_common.f")
            + sorted((r / "rtl/lane").glob("*.sv"))
            + unit_sim.file_list("dv/assertions/amp_common_chk.f")
            + unit_sim.unit_checkers(("amp_lane", "amp_match"))
            + [BENCH_DIR / f"{TOP}.sv"])


@pytest.mark.parametrize("module", MODULES)
@pytest.mark.parametrize("config", (0, 1))
def test_match_lane(config, module):
    unit_sim.build(BENCH, TOP, sources(), config)
    unit_sim.run(BENCH, TOP, BENCH_DIR, config, module, SEEDS[config])

"""Unit tests of the Huffman table builder (amp_huff_builder) in both configurations."""

import sys
from pathlib import Path

import pytest

import unit_sim

BENCH = "huff"
TOP = "tb_huff"
BENCH_DIR = Path(__file__).resolve().parent / BENCH
CASES = unit_sim.REPO / "dv" / "tests" / "cases"
MODULES = ("hb_test_random", "hb_test_corner", "hb_test_auto", "hb_test_reset", "hb_test_hold",
           "hb_test_latency")
SEEDS = {0: 21, 1: 22}


def huff_sources(folder):
    """The builder's files: packages first, the unit-synthesis wrapper left out."""
    files = sorted(folder.glob("*.sv"))
    pkgs = [f for f in files if f.name.endswith("_pkg.sv")]
    return pkgs + [f for f in files if f not in pkgs and not f.name.endswith("_flat.sv")]


def sources():
    r = unit_sim.REPO
    return ([r / "rtl/pkg/amp_cfg_pkg.sv", r / "rtl/pkg/amp_pkg.sv"]
            + [r / f"rtl/if/{n}.sv" for n in ("amp_hist_if", "amp_htab_if")]
            + unit_sim.file_list("rtl/common/amp_common.f")
            + huff_sources(r / "rtl/huff")
            + unit_sim.file_list("dv/assertions/amp_common_chk.f")
            + unit_sim.unit_checkers(("amp_huff",))
            + [BENCH_DIR / f"{TOP}.sv"])


@pytest.mark.parametrize("module", MODULES)
@pytest.mark.parametrize("config", (0, 1))
def test_huff(config, module):
    # The histogram generators live with the other test inputs; the runner hands sys.path to
    # the simulator's Python.
    if str(CASES) not in sys.path:
        sys.path.insert(0, str(CASES))
    unit_sim.build(BENCH, TOP, sources(), config)
    unit_sim.run(BENCH, TOP, BENCH_DIR, config, module, SEEDS[config])

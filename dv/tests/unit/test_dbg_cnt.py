"""Unit test of the performance counters (amp_dbg_cnt, doc/units/debug_perf.rst,
"Performance counters"): snapshots at the wraps of the low half and of the whole counter,
both configurations' counter counts."""

from pathlib import Path

import pytest

import unit_sim

BENCH = "dbg_cnt"
TOP = "tb_dbg_cnt"
BENCH_DIR = Path(__file__).resolve().parent / BENCH
SEEDS = {0: 61, 1: 62}


def sources():
    r = unit_sim.REPO
    return ([r / "rtl/pkg/amp_cfg_pkg.sv", r / "rtl/pkg/amp_pkg.sv", r / "rtl/dbg/amp_dbg_pkg.sv",
             r / "rtl/dbg/amp_dbg_cnt.sv", BENCH_DIR / f"{TOP}.sv"])


@pytest.mark.parametrize("config", (0, 1))
def test_dbg_cnt_wrap(config):
    unit_sim.build(BENCH, TOP, sources(), config)
    unit_sim.run(BENCH, TOP, BENCH_DIR, config, "dc_test_wrap", SEEDS[config])

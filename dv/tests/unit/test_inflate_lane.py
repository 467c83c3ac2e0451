"""Unit tests of the inflate lane (amp_inf_lane with its copy engine) at both configurations'
bus widths.

While dynamic inflate is not complete (PENDING in inflate/inf_test_base.py), a job on a
dynamic stream may answer UNSUPPORTED: the answer is checked, every other job must match the
model, and the test is then an expected failure naming the jobs (doc/known_issues.rst)."""

import json
import sys
from pathlib import Path

import pytest

import unit_sim

BENCH = "inflate"
TOP = "tb_inf_lane"
BENCH_DIR = Path(__file__).resolve().parent / BENCH
CASES_DIR = unit_sim.REPO / "dv" / "tests" / "cases"
MODULES = ("inf_test_streams", "inf_test_stall", "inf_test_tables")
SEEDS = {0: 21, 1: 22}
LANE_DIRS = ("rtl/inflate/", "rtl/copy/", "rtl/feed/amp_cksum.sv")
# The lane's interface ports: read and write requesters, block hold, debug window
LANE_IFS = ("amp_rd_if.sv", "amp_wr_if.sv", "amp_dbg_blk_if.sv", "amp_dbg_win_if.sv")


def sources():
    r = unit_sim.REPO
    lane = [p for p in unit_sim.file_list("rtl/amp_cde.f")
            if str(p.relative_to(r)).startswith(LANE_DIRS) and p.name != "amp_inf_path.sv"]
    return ([r / "rtl/pkg/amp_cfg_pkg.sv", r / "rtl/pkg/amp_pkg.sv"]
            + unit_sim.file_list("rtl/common/amp_common.f")
            + [r / "rtl/if" / f for f in LANE_IFS]
            + [p for p in lane if p.name.endswith("_pkg.sv")]
            + [p for p in lane if not p.name.endswith("_pkg.sv")]
            + unit_sim.file_list("dv/assertions/amp_common_chk.f")
            + unit_sim.unit_checkers(("amp_inf", "amp_copy"))
            + [BENCH_DIR / f"{TOP}.sv"])


@pytest.mark.parametrize("module", MODULES)
@pytest.mark.parametrize("config", (0, 1))
def test_inflate_lane(config, module):
    if str(CASES_DIR) not in sys.path:
        sys.path.insert(0, str(CASES_DIR))
    unit_sim.build(BENCH, TOP, sources(), config)
    result = unit_sim.build_root() / f"{BENCH}_cfg{config}" / f"{module}.result.json"
    if result.exists():
        result.unlink()
    unit_sim.run(BENCH, TOP, BENCH_DIR, config, module, SEEDS[config])
    if not result.is_file():
        raise AssertionError(f"{module}: the test wrote no result file {result}")
    found = json.loads(result.read_text())
    if found["unsupported"]:
        names = found["unsupported"]
        pytest.xfail(f"{len(names)} of {found['jobs']} jobs answered UNSUPPORTED (checked): "
                     f"{', '.join(names[:6])}")

"""The inflate lane's dynamic header and table fill against the cycle bound per block header
of doc/units/inflate_lane.rst (the header parse, the fills with zero literal/length lengths
skipped, the worst case), on headers with many zero lengths, at both configurations' bus
widths (inflate/inf_test_fill.py)."""

import json
import sys

import pytest

import test_inflate_lane as lane
import unit_sim

MODULE = "inf_test_fill"
SEEDS = {0: 31, 1: 32}


@pytest.mark.parametrize("config", (0, 1))
def test_inflate_fill(config):
    """The simulation checks every header against the bound without the skip and the worst
    case (hard); here each header is judged against the bound with the skip."""
    if str(lane.CASES_DIR) not in sys.path:
        sys.path.insert(0, str(lane.CASES_DIR))
    unit_sim.build(lane.BENCH, lane.TOP, lane.sources(), config)
    out = unit_sim.build_root() / f"{lane.BENCH}_cfg{config}"
    result = out / f"{MODULE}.result.json"
    rows_file = out / "fill_rows.json"
    for path in (result, rows_file):
        if path.exists():
            path.unlink()
    unit_sim.run(lane.BENCH, lane.TOP, lane.BENCH_DIR, config, MODULE, SEEDS[config])
    if not result.is_file() or not rows_file.is_file():
        raise AssertionError(f"{MODULE}: the test wrote no result file in {out}")
    found = json.loads(result.read_text())
    if found["unsupported"]:
        raise AssertionError(f"jobs answered UNSUPPORTED: {found['unsupported']}")
    rows = json.loads(rows_file.read_text())
    over = [r for r in rows if r["measured"] > r["bound"]]
    if over:
        worst = max(over, key=lambda r: r["measured"] - r["bound"])
        raise AssertionError(f"zero-length skip: {len(over)} of {len(rows)} headers above the bound "
                     f"with the skip, e.g. {worst['job']} block {worst['block']}: "
                     f"{worst['measured']} cycles, bound {worst['bound']}")

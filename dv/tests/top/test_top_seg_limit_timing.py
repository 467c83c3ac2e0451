"""A segment's write limit follows from the descriptor and the source alone
(tc_seg_limit_timing.TcSegLimitTiming): one job whose segment 1 needs more than its staging
slot but not more than the room left after segment 0, run with its segments side by side and
again with segment 1 behind a busy lane, gives the model's record both times
(doc/compressed_output.rst: the bytes a job writes never depend on lane assignment or the
cycle a job starts; doc/units/segment_scheduler.rst, "Output placement")."""

import pytest

import amp_sim

# (case, configuration, runs): a two-lane job in both configurations, both runs in one
# simulation; the one-lane job of two segments one after the other (its first segment is the
# 512 KiB that sequential segments hold, whatever the configuration) in the server
# configuration, each run in a simulation of its own (about 70,000 cycles each).
CASES = [pytest.param("two_lane", 0, "side,behind", id="two_lane-cfg0"),
         pytest.param("two_lane", 1, "side,behind", id="two_lane-cfg1"),
         pytest.param("one_lane", 0, "side", id="one_lane-side-cfg0"),
         pytest.param("one_lane", 0, "behind", id="one_lane-behind-cfg0")]


@pytest.mark.parametrize("case,config,runs", CASES)
def test_top_seg_limit_timing(top_build, case, config, runs):
    amp_sim.run(top_build(config), "tc_seg_limit_timing", "TcSegLimitTiming",
                {"config": config, "case": case, "runs": runs}, seed=531 + config,
                name=f"seg_limit_timing_{case}_{runs.replace(',', '_')}_cfg{config}")

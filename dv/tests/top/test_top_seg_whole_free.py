"""A whole compress job behind a full job table (tc_seg_whole_free.TcSegWholeFree): two
two-lane jobs hold both entries of the job table, their completion records held back by a
late write response; a 4 KiB one-lane job posted behind them must start on the first lane
that no segment wants (doc/units/segment_scheduler.rst, "Job table": whole jobs are never
held behind the job table while a lane is free; doc/architecture.rst, "Data flow of a
compress job": a job that fits one segment goes whole to a free lane) and complete before
them, with every output equal to the model's."""

import pytest

import amp_sim

# Server: 20-cycle memory, the B of each two-lane job's last output burst held 8,000 cycles.
# Bring-up (two lanes): the second two-lane job's segments take the lanes the first one frees,
# so a lane is free for the whole job only when the second job's first segment ends, about
# 9,000 cycles (36 KB at 4 B a cycle) after the first job's lanes free; the hold is 20,000
# cycles there, so that both entries are still taken then.
CASES = [pytest.param(0, {"hold": 8000}, id="cfg0"),
         pytest.param(1, {"hold": 20000}, id="cfg1")]


@pytest.mark.parametrize("config,extra", CASES)
def test_top_seg_whole_free(top_build, config, extra):
    amp_sim.run(top_build(config), "tc_seg_whole_free", "TcSegWholeFree",
                dict(extra, config=config, latency=20), seed=521 + config,
                name=f"seg_whole_free_cfg{config}")

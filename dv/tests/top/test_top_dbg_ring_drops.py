"""Job trace ring records dropped at a full record FIFO, with the checkers bound
(tc_dbg_ring_drops.py).

Server configuration only: in bring-up the write DMA holds 4 bursts awaiting B over all its
requesters (``max_wr_outstanding``, doc/units/write_dma.rst), so the ring's own 4 slow writes
in flight hold back the completion records as well, completions come no faster than the ring
drains and its FIFO never fills (seen in a bring-up run: 20 records written for 20
completions)."""

import os

import amp_sim

# Added to every seed: AMP_SEED_OFFSET=n reruns the same tests on other seeds.
SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))


def test_top_dbg_ring_drops(top_build):
    amp_sim.run(top_build(0), "tc_dbg_ring_drops", "TcDbgRingDrops", {"config": 0},
                seed=SEED_OFFSET + 325, name="dbg_ring_drops_cfg0")

"""A failed segment move (tc_seg_move_err.TcSegMoveErr), both configurations, 20-cycle
memory: a two-segment stored compress job of random bytes (80 KiB bring-up, 400 KiB server)
whose second segment outgrows its output hold, is staged at B_1 and moved to F_1; the move's
first, second or twelfth write burst is answered SLVERR. The record must carry WR_SLVERR with
produced at the failed burst's first byte X (doc/descriptors.rst, "First error"), the bytes
before X the model's stream; the queue then continues."""

import os

import pytest

import amp_sim

SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))
# (config, format, failed burst of the move, destination offset past a 4 KiB boundary, or
# None: drawn from the seed). Offsets 82 (bring-up) and 132 (server) put F_1 34 and 94 bytes
# below the second burst's block boundary.
CASES = [(1, "zlib", "second", 82), (1, "zlib", "first", None), (1, "gzip", "second", None),
         (1, "raw", "later", None), (0, "gzip", "second", 132), (0, "gzip", "first", None),
         (0, "raw", "second", None), (0, "zlib", "later", None)]


@pytest.mark.parametrize("config,fmt,burst,dst_off", [
    pytest.param(*case, id=f"cfg{case[0]}-{case[1]}-{case[2]}") for case in CASES])
def test_top_seg_move_err(top_build, config, fmt, burst, dst_off):
    params = {"config": config, "fmt": fmt, "burst": burst, "latency": 20}
    if dst_off is not None:
        params["dst_off"] = dst_off
    amp_sim.run(top_build(config), "tc_seg_move_err", "TcSegMoveErr", params,
                seed=SEED_OFFSET + 3301 + 2 * CASES.index((config, fmt, burst, dst_off)),
                name=f"seg_move_err_{fmt}_{burst}_cfg{config}")

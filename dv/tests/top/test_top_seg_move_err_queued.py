"""A failed move beside other moves of its job (tc_seg_move_err_queued.TcSegMoveErrQueued),
server configuration, 20-cycle memory: a four-lane stored compress job of 768 KiB of random bytes
whose segments 1 to 3 are staged and moved; the move of segment 2 or 3, given to the mover
while the move before it still runs, or a late burst of the move of segment 1 with the move
of segment 2 behind it, takes SLVERR on a write burst, on a read of its staging slot, or on
both (the write burst below the read); or the next segment's staged write fails first, while
the move is in flight. The record must follow doc/descriptors.rst, "First error": produced =
X (the move's failed burst's first byte) after its write error, F_i after its read error
alone, the bytes before it the model's stream; the queue then continues. Four cases run in
make test, the rest under make test-long."""

import os

import pytest

from seg_wr_outcome import case_param, run_case

SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))
# (id, failing move's segment, write burst (0: none), read error, format, destination offset
# past a 4 KiB boundary or None: drawn from the seed[, staged write error of the next
# segment before the move's])
# Offset 206 puts gzip's F_2 (335,922) on an 8-beat block boundary (the move's first burst
# a whole block).
CASES = [("seg2-wr2", 2, 2, False, "gzip", 132),
         ("seg3-wr5", 3, 5, False, "zlib", None),
         ("seg2-rd", 2, 0, True, "raw", None),
         ("seg2-wr3-rd", 2, 3, True, "gzip", 40),
         ("seg3-wr2-rd", 3, 2, True, "zlib", None),
         ("seg1-wr650", 1, 650, False, "gzip", None),
         ("seg2-wr700-rd", 2, 700, True, "raw", 200),
         ("seg1-wr650-stage2", 1, 650, False, "zlib", None, True),
         ("seg1-stage2", 1, 0, False, "raw", None, True),
         ("seg2-wr2-aligned", 2, 2, False, "gzip", 206)]
# Cases whose failing record differs from the rule in its checksum alone.
XFAIL_CHECKSUM = {}
# Cases of make test; the others run under make test-long.
SHORT = ("seg2-wr2", "seg2-wr3-rd", "seg1-wr650", "seg1-stage2")


def param(case: tuple):
    base = case_param(case + (False,) * (7 - len(case)), XFAIL_CHECKSUM)
    if case[0] in SHORT:
        return base
    return pytest.param(*base.values, marks=[*base.marks, pytest.mark.long], id=base.id)


@pytest.mark.parametrize("case,seg,wr,rd,fmt,dst_off,stage", [param(c) for c in CASES])
def test_top_seg_move_err_queued(top_build, case, seg, wr, rd, fmt, dst_off, stage):
    index = [c[0] for c in CASES].index(case)
    params = {"seg": seg, "wr": wr, "rd": rd, "stage": stage, "fmt": fmt, "latency": 20}
    if dst_off is not None:
        params["dst_off"] = dst_off
    run_case(top_build, 0, "tc_seg_move_err_queued", "TcSegMoveErrQueued", params,
             seed=SEED_OFFSET + 3551 + 2 * index, name=f"seg_move_err_queued_{case}")

"""A failed segment move while the other job-table entry's move runs in the shared mover
(tc_seg_table_move_err.TcSegTableMoveErr): two two-lane stored compress jobs of random bytes,
each with its segment 1 staged and moved, posted together (server: side by side on the four
lanes; bring-up: the second job's segments take the lanes as the first job's segments end,
and its move comes while the first job's long move still runs); SLVERR on a burst of the
first move in the mover after the second one has started reading, or on the second move's
second burst; 20-cycle memory. The failing job's record must follow doc/descriptors.rst,
"First error" (produced = X, the failed burst's first byte; the bytes before X the model's
stream; consumed = src_len and the source's checksum), the other job complete with the
model's record and output, and a job on each queue after them complete."""

import os

import pytest

from seg_wr_outcome import case_param, run_case

SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))
# Job sizes by configuration: server, A's segments 155,648 + 172,032 bytes and B's 163,840 +
# 180,224, both segments 1 past the 128 KiB output hold at their segment 0's end; bring-up,
# A's 229,376 + 262,144 (its move of 262,144 bytes shares the read port with B's two lanes)
# and B's 61,440 + 69,632: B's segments take the lanes as A's end, B's segment 1 about 8,000
# cycles before B's segment 0 ends, so it outgrows the 16 KiB hold and is moved, and it
# ends while A's move still runs.
INPUTS = {0: ("random:327680", "random:344064"), 1: ("random:491520", "random:131072")}
# (id, config, failing move, queues, A's format, B's format)
CASES = [("cfg0-first", 0, "first", 2, "gzip", "zlib"),
         ("cfg0-second", 0, "second", 1, "zlib", "raw"),
         ("cfg1-first", 1, "first", 1, "zlib", "gzip"),
         ("cfg1-second", 1, "second", 2, "raw", "zlib")]
# Cases whose failing record differs from the rule in its checksum alone.
XFAIL_CHECKSUM = {}


@pytest.mark.parametrize("case,config,fail,queues,a_fmt,b_fmt", [case_param(c, XFAIL_CHECKSUM) for c in CASES])
def test_top_seg_table_move_err(top_build, case, config, fail, queues, a_fmt, b_fmt):
    index = [c[0] for c in CASES].index(case)
    a_input, b_input = INPUTS[config]
    run_case(top_build, config, "tc_seg_table_move_err", "TcSegTableMoveErr",
             {"fail": fail, "queues": queues, "a_input": a_input, "a_fmt": a_fmt,
              "b_input": b_input, "b_fmt": b_fmt, "latency": 20},
             seed=SEED_OFFSET + 3451 + 2 * index, name=f"seg_table_move_err_{case}")

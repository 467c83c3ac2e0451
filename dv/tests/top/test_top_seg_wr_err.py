"""Destination write errors in a segment's own bursts (tc_seg_wr_err.TcSegWrErr): a
multi-segment compress job (lanes 2 in both configurations, lanes 4 in the server
configuration; zlib and gzip; stored, fixed and dynamic) whose write burst is answered SLVERR
or DECERR at segment 0's first burst, at segment 0's last burst while segment 1 still runs,
or in the middle of a later segment written at its final address after its release; 20-cycle
memory. The record must follow doc/descriptors.rst, "First error": produced = X, the failed
burst's first byte, the bytes before X the model's stream, consumed = src_len; the queue's
next job (two segments) completes with the model's record and output. The record's checksum,
which the completion record does not specify after an error, is compared with the source's
only in the cases where every later segment has read its source before the job stops
(dv/tb/amp_partial.py)."""

import os

import pytest

from seg_wr_outcome import case_param, run_case

SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))
# (id, config, lanes, input, prime, fmt, huff, where, released segment, response). For
# seg0_last segment 1 reads 8 KiB (bring-up: 2,048 cycles at 4 B a cycle; server, four
# lanes, 12 KiB: 1,536 cycles at 8 B) or 20 KiB (server, two lanes: 2,560 cycles) more than
# segment 0, more than segment 0's last blocks take after its search with these codings; a
# released segment's output before its release fits its lane's output hold (16 KiB
# bring-up, 128 KiB server).
CASES = [
    ("cfg1-l2-zlib-fixed-seg0_last", 1, 2, "mix:122880", 0, "zlib", "fixed", "seg0_last", 1,
     "SLVERR"),
    ("cfg1-l2-gzip-stored-seg0_last", 1, 2, "random:122880", 0, "gzip", "stored", "seg0_last",
     1, "DECERR"),
    ("cfg1-l2-gzip-dynamic-seg0_first", 1, 2, "text:90000", 1024, "gzip", "dynamic",
     "seg0_first", 1, "SLVERR"),
    ("cfg1-l2-zlib-dynamic-seg1_released", 1, 2, "bin_records:70000", 0, "zlib", "dynamic",
     "released", 1, "SLVERR"),
    ("cfg0-l4-gzip-stored-seg0_last", 0, 4, "random:233472", 0, "gzip", "stored",
     "seg0_last", 1, "SLVERR"),
    ("cfg0-l4-zlib-dynamic-seg0_first", 0, 4, "mix:229376", 8192, "zlib", "dynamic",
     "seg0_first", 1, "DECERR"),
    ("cfg0-l4-gzip-fixed-seg2_released", 0, 4, "text:262144", 4096, "gzip", "fixed",
     "released", 2, "SLVERR"),
    ("cfg0-l2-zlib-fixed-seg0_last", 0, 2, "text:307200", 0, "zlib", "fixed", "seg0_last", 1,
     "DECERR"),
    ("cfg0-l2-gzip-stored-seg1_released", 0, 2, "random:140000", 0, "gzip", "stored",
     "released", 1, "SLVERR"),
]
# Cases in which a later segment still reads its source when segment 0's write fails: the
# job's other lanes stop at the error before they have read their source, so the record's
# checksum, which the completion record does not specify after an error, is not compared
# there (every other field, the bytes before the failed burst and the next job are).
CHECKSUM_UNCOMPARED = ("cfg1-l2-zlib-fixed-seg0_last", "cfg1-l2-gzip-stored-seg0_last",
                       "cfg0-l4-gzip-stored-seg0_last", "cfg0-l4-zlib-dynamic-seg0_first",
                       "cfg0-l2-zlib-fixed-seg0_last")


@pytest.mark.parametrize("case,config,lanes,spec,prime,fmt,huff,where,seg,resp",
                         [case_param(c, {}) for c in CASES])
def test_top_seg_wr_err(top_build, case, config, lanes, spec, prime, fmt, huff, where, seg,
                        resp):
    index = [c[0] for c in CASES].index(case)
    run_case(top_build, config, "tc_seg_wr_err", "TcSegWrErr",
             {"lanes": lanes, "input": spec, "prime": prime, "fmt": fmt, "huff": huff,
              "where": where, "seg": seg, "resp": resp, "latency": 20},
             seed=SEED_OFFSET + 3401 + 2 * index, name=f"seg_wr_err_{case}",
             checksum=case not in CHECKSUM_UNCOMPARED)

"""Failed segment moves of a four-lane job (tc_seg4_move_err.TcSeg4MoveErr), server
configuration, 20-cycle memory: a compress job of four side-by-side segments whose segments 1
to 3 outgrow their lanes' output holds, so each is staged at B_i and moved to F_i; the second
or third move's first or a later write burst is answered SLVERR or DECERR, the earlier moves
OKAY. Huffman-coded segments (fixed and dynamic) of random bytes, and of a compressible head
(text or the mix, segment 0) before random bytes; the destination off any word or burst
boundary. The record must follow doc/descriptors.rst, "First error" (produced = X, the failed
burst's first byte; the bytes before X the model's stream; consumed = src_len and the source's
checksum); a four-lane job on the same queue then completes with the model's record and
output. Two cases run in make test, the other four under make test-long."""

import os

import pytest

from seg_wr_outcome import case_param, run_case

SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))
# 749,568 bytes (183 blocks of 4 KiB) split 147,456, 172,032, 200,704 and 229,376 bytes
# (doc/compressed_output.rst, "Segments"): segment 1's Huffman-coded random bytes (1.00 to
# 1.06 times their size) pass the 128 KiB hold before segment 0's 147,456 bytes have been
# searched and written; segments 2 and 3, longer, pass it before the moves ahead of them are
# done. With the compressible head, segment 0 holds the head exactly.
RANDOM = "random:749568"
TEXT_HEAD = "head=text:147456+random:602112"
MIX_HEAD = "head=mix:147456+random:602112"
# (id, input, format, huff, failed move, its failed burst, response, destination offset past
# a 4 KiB boundary)
CASES = [
    ("fixed-random-move2-first-slverr", RANDOM, "zlib", "fixed", 2, 1, "SLVERR", 77),
    ("dynamic-random-move3-later-decerr", RANDOM, "gzip", "dynamic", 3, 9, "DECERR", 1141),
    ("dynamic-text-move2-later-slverr", TEXT_HEAD, "raw", "dynamic", 2, 6, "SLVERR", 2069),
    ("fixed-mix-move3-first-decerr", MIX_HEAD, "zlib", "fixed", 3, 1, "DECERR", 3001),
    ("fixed-text-move3-later-slverr", TEXT_HEAD, "gzip", "fixed", 3, 30, "SLVERR", 509),
    ("dynamic-mix-move2-second-decerr", MIX_HEAD, "zlib", "dynamic", 2, 2, "DECERR", 3555),
]
# Cases whose failing record differs from the rule in its checksum alone.
XFAIL_CHECKSUM = {}
# Cases of make test (a fixed and a dynamic job, SLVERR and DECERR); the others run under make
# test-long.
SHORT = ("fixed-random-move2-first-slverr", "dynamic-mix-move2-second-decerr")


def param(case: tuple):
    base = case_param(case, XFAIL_CHECKSUM)
    if case[0] in SHORT:
        return base
    return pytest.param(*base.values, marks=[*base.marks, pytest.mark.long], id=base.id)


@pytest.mark.parametrize("case,spec,fmt,huff,move,burst,resp,dst_off", [param(c) for c in CASES])
def test_top_seg_move_err4(top_build, case, spec, fmt, huff, move, burst, resp, dst_off):
    index = [c[0] for c in CASES].index(case)
    run_case(top_build, 0, "tc_seg4_move_err", "TcSeg4MoveErr",
             {"input": spec, "fmt": fmt, "huff": huff, "move": move, "burst": burst,
              "resp": resp, "dst_off": dst_off, "latency": 20},
             seed=SEED_OFFSET + 3501 + 2 * index, name=f"seg_move_err4_{case}")

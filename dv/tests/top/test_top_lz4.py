"""LZ4 block decompress jobs (format 4) at the top level, in both configurations
(tc_lz4_jobs.TcLz4Jobs): blocks of Python's lz4.block from the project's inputs (default,
fast and high-compression modes, 1 B to 20 KiB), the hand-made blocks of every literal and
match length class and offset (dv/tests/cases/gen_lz4_cases.py), the invalid blocks, blocks
of lz4.block changed at random by a fixed seed, matches past 32 KiB read back from the destination, and LZ4 jobs between zlib, gzip and
Zstandard jobs; the package set again under memory stalls. Expected records and output come from the reference model (ampmodel.lz4), whose
output of each valid block is checked to be the original, as lz4.block's is. In the server
configuration the package set must run two jobs at once (both inflate lanes). The 200 KiB
blocks run under make test-long.

While the build lacks LZ4 (lz4_top), every test here is an expected failure that has
checked the build's BAD_FORMAT answers.
"""

import os

import pytest

import lz4_top

SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))
SETS = ("package", "hand", "invalid", "far", "package_stall", "mixed", "corrupt", "large")
# Sets run again with other memory timing: (the set whose sources they take, parameters).
STALLED = {"package_stall": ("package", {"latency": 150, "wr_latency": 40,
                                         "backpressure": 0.3})}
# Memory timing of the other sets: 50-cycle reads, 10-cycle write responses.
TIMING = {"latency": 50, "wr_latency": 10}


def _params():
    out = []
    for config in (0, 1):
        for name in SETS:
            marks = [lz4_top.xfail_unbuilt]
            if name == "large":
                if config == 1:
                    continue
                marks.append(pytest.mark.long)
            out.append(pytest.param(config, name, id=f"cfg{config}-{name}", marks=marks))
    return out


@pytest.mark.parametrize("config,name", _params())
def test_top_lz4(top_build, config, name):
    source, params = STALLED.get(name, (name, TIMING))
    items = lz4_top.source_set(source, config)
    label = f"lz4_{name}_cfg{config}"
    params = dict(params, set_file=str(lz4_top.save(items, label)))
    if source == "package" and config == 0:
        params["lanes_busy"] = True
    lz4_top.run(top_build, config, "tc_lz4_jobs", "TcLz4Jobs", params,
                seed=SEED_OFFSET + 401 + config + 2 * SETS.index(name), name=label)

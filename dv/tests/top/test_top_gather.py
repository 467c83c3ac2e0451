"""Source gather at the top level (doc/descriptors.rst, "Gather list"; doc/units/gather.rst),
both configurations: one to a hundred elements, odd element and list alignments and lengths,
zero-length elements first, in the middle and last, entries past the last byte used (one of
them with a bad address, which the job must not reach), compress on one lane (huff fixed,
dynamic and auto, whose stored choice reads the source again) and on two lanes in segments
with priming, decompress of Python's zlib streams, and the list's failures: a list whose bytes
answer SLVERR, an element that answers SLVERR, a list shorter than the source, an entry with
address bits 63..48 set, gather_count 0.

Every output is compared byte for byte with the reference model's (which takes the gathered
bytes) and a compress output is inflated by Python's zlib back to its source; every record
field is checked against the model. A failing job is checked on its status, code and offset,
and the same job with a good list must then complete normally on the queue.
"""

import pytest

import amp_sim


ONE_LANE = [
    {"op": "compress", "input": "text:3000", "fmt": "zlib", "huff": "fixed", "pieces": [-1]},
    {"op": "compress", "input": "mix:5000", "fmt": "gzip", "huff": "dynamic",
     "pieces": [1, 0, 31, 33, 255, 0, 4097, -1], "tail": 3},
    {"op": "compress", "input": "text:3000", "fmt": "raw", "huff": "auto", "level": "default",
     "pieces": {"count": 100, "zeros": [0, 50, 100]}},
]
SEGMENTS = [
    {"op": "compress", "input": "mix:70000", "fmt": "zlib", "huff": "dynamic", "lanes": 2,
     "prime": 1024, "pieces": {"count": 24, "zeros": [5]}, "tail": 2},
]
DECOMPRESS = [
    {"op": "decompress", "input": "text:20000", "fmt": "zlib", "zlevel": 6,
     "pieces": {"count": 40, "zeros": [0, 17]}},
    {"op": "decompress", "input": "mix:6000", "fmt": "gzip", "zlevel": 1, "pieces": [-1],
     "tail": 1},
    {"op": "decompress", "input": "random:3000", "fmt": "raw", "zlevel": 0,
     "pieces": [3, 0, 7, 1, 64, 65, -1]},
]
FAULTS = [
    {"op": "compress", "input": "text:2000", "fmt": "zlib", "fault": "list_slverr",
     "pieces": {"count": 5}},
    {"op": "decompress", "input": "text:8000", "fmt": "gzip", "fault": "data_slverr",
     "pieces": {"count": 6}},
    {"op": "compress", "input": "text:2000", "fmt": "raw", "fault": "short",
     "pieces": {"count": 4, "zeros": [2]}},
    {"op": "decompress", "input": "text:4000", "fmt": "zlib", "fault": "short",
     "pieces": {"count": 3}},
    {"op": "compress", "input": "mix:3000", "fmt": "gzip", "fault": "high_addr",
     "pieces": {"count": 5}},
    {"op": "decompress", "input": "text:1000", "fmt": "raw", "fault": "count0",
     "pieces": {"count": 2}},
]
GROUPS = {"one_lane": ONE_LANE, "segments": SEGMENTS, "decompress": DECOMPRESS,
          "faults": FAULTS}


@pytest.mark.parametrize("group", sorted(GROUPS))
@pytest.mark.parametrize("config", (0, 1), ids=("cfg0", "cfg1"))
def test_top_gather(top_build, config, group):
    params = {"config": config, "jobs": GROUPS[group]}
    amp_sim.run(top_build(config), "tc_gather", "TcGather", params, seed=71 + config,
                name=f"gather_{group}_cfg{config}")

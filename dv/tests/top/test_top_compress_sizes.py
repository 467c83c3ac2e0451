"""Compress inputs around the configuration's window and block sizes, the crafted corner cases
of the match search, and memory latency and back-pressure, in both configurations."""

import pytest

import amp_sim

# name: (configuration, job list, memory parameters). Window: 32 KiB server, 4 KiB bring-up;
# token block: 16K tokens server, 4K bring-up (literals:N gives exactly N tokens); stored
# blocks: 65535 bytes.
CASES = {
    "window_server": (0, [{"input": "text:32768", "fmt": "gzip", "level": "default"},
                          {"input": "text:32769", "fmt": "raw"}], {}),
    "window_bringup": (1, [{"input": "text:4095", "fmt": "zlib"},
                           {"input": "text:4096", "fmt": "gzip", "level": "default"},
                           {"input": "text:4097", "fmt": "raw"}], {}),
    "blocks_server": (0, [{"input": "literals:16384", "fmt": "raw"},
                          {"input": "literals:16385", "fmt": "zlib", "level": "default"}], {}),
    "blocks_bringup": (1, [{"input": "literals:4096", "fmt": "gzip"},
                           {"input": "literals:4097", "fmt": "raw", "level": "default"},
                           {"input": "literals:8193", "fmt": "zlib"}], {}),
    "stored_blocks_server": (0, [{"input": "random:65535", "huff": "stored", "fmt": "gzip"},
                                 {"input": "random:65536", "huff": "stored", "fmt": "zlib"}],
                             {}),
    "stored_blocks_bringup": (1, [{"input": "random:65536", "huff": "stored", "fmt": "raw"}],
                              {}),
    # A match of length 258 at distance exactly WIN, inside one segment (one lane).
    "far258_server": (0, [{"input": "far258", "fmt": "zlib", "level": "default",
                           "require_match": [258, "WIN"]}], {}),
    "far258_bringup": (1, [{"input": "far258", "fmt": "gzip", "require_match": [258, "WIN"]},
                           {"input": "far258", "fmt": "raw", "level": "default",
                            "require_match": [258, "WIN"]}], {}),
    # Each window reads a hash bank while the two windows before it still write to it.
    "bank_updates_server": (0, [{"input": "bank_updates:3000", "fmt": "raw"},
                                {"input": "bank_updates:3000", "level": "default"},
                                {"input": "zeros:2000", "fmt": "zlib"},
                                {"input": "period:8:1000"}, {"input": "period:16:1000"}], {}),
    "bank_updates_bringup": (1, [{"input": "bank_updates:3000", "fmt": "raw"},
                                 {"input": "bank_updates:3000", "level": "default"},
                                 {"input": "zeros:2000", "fmt": "zlib"},
                                 {"input": "period:4:1000"}, {"input": "period:8:1000"}], {}),
    # Memory timing: 100- and 200-cycle latency, back-pressure on every channel, unaligned
    # buffers.
    "latency100_server": (0, [{"input": "text:3000", "fmt": "gzip"},
                              {"input": "random:2000", "huff": "stored", "fmt": "zlib"}],
                          {"latency": 100}),
    "latency200_server": (0, [{"input": "text:2000", "fmt": "raw", "level": "default"},
                              {"input": "zeros:1000", "huff": "stored", "fmt": "gzip"}],
                          {"latency": 200}),
    "latency200_bringup": (1, [{"input": "text:3000", "fmt": "zlib", "level": "default"},
                               {"input": "random:2000", "huff": "stored", "fmt": "gzip"}],
                           {"latency": 200}),
    "backpressure_server": (0, [{"input": "text:5000", "fmt": "zlib", "src_offset": 13,
                                 "dst_offset": 7},
                                {"input": "runs:3000", "huff": "stored", "dst_offset": 31},
                                {"input": "text:2000", "level": "default", "fmt": "gzip",
                                 "src_offset": 61}],
                            {"backpressure": 0.3, "latency": 20}),
    "backpressure_bringup": (1, [{"input": "text:5000", "fmt": "gzip", "src_offset": 5,
                                  "dst_offset": 9},
                                 {"input": "runs:3000", "huff": "stored", "src_offset": 15}],
                             {"backpressure": 0.4}),
    # Jobs of several queues at once (they run on free lanes in parallel).
    "queues_together_server": (0, [{"input": "text:4000", "fmt": "zlib", "queue": 0},
                                   {"input": "random:3000", "fmt": "gzip", "queue": 1},
                                   {"input": "zeros:5000", "fmt": "raw", "queue": 2},
                                   {"input": "text:1000", "huff": "stored", "queue": 3}],
                               {"queues": 4, "together": True, "latency": 50}),
    # Output past dst_cap: cut at dst_cap, OUT_OVERFLOW (doc/descriptors.rst, error codes).
    "out_overflow_server": (0, [{"input": "text:3000", "fmt": "zlib", "dst_cap": 500,
                                 "expect_code": "OUT_OVERFLOW"},
                                {"input": "random:2000", "huff": "stored", "dst_cap": 1000,
                                 "dst_offset": 3, "expect_code": "OUT_OVERFLOW"},
                                {"input": "text:300", "fmt": "gzip"}], {}),
    # Medium inputs of every kind, each once.
    "kinds_server": (0, [{"input": "case:zeros70000.bin", "fmt": "gzip"},
                         {"input": "case:random50000.bin", "fmt": "zlib", "level": "default"}],
                     {}),
    "kinds_bringup": (1, [{"input": "case:text100000.txt", "fmt": "raw"}], {}),
}


@pytest.mark.parametrize("name", tuple(CASES))
def test_top_compress_sizes(top_build, name):
    config, jobs, mem = CASES[name]
    params = dict(mem, config=config, jobs=jobs)
    amp_sim.run(top_build(config), "tc_cmp_jobs", "TcCmpJobs", params, seed=51 + config,
                name=f"cmp_{name}")

"""Dynamic and auto Huffman coding at the top level: every data kind under every huff, the
format corners of the dynamic codes (a code limited to 15 bits, a single distance code and
none, the longest length codes, the Adler-32 wrap), blocks where auto picks each coding, and
memory latency and back-pressure, in both configurations. Every output is checked byte for
byte against the reference model and inflated by Python's zlib; a job with ``stream`` also
checks, on the model's stream parsed independently, that the case holds its construct
(TcCmpJobs)."""

import pytest

import cmp_huff

KINDS = ("text", "random", "runs", "all256", "mix")


def kinds(huff, size, fmts=("raw", "zlib", "gzip")):
    jobs = []
    for i, kind in enumerate(KINDS):
        job = {"input": f"{kind}:{size}", "huff": huff, "fmt": fmts[i % len(fmts)],
               "level": ("fast", "default")[i % 2]}
        if huff == "auto" and kind == "random":
            job["stream"] = {"all": "stored"}
        if kind == "text" and job["level"] == "fast":
            # Level fast hashes three bytes: text has matches of exactly 3 (length code 257).
            job["stream"] = {"length_symbol": 257}
        jobs.append(job)
    return jobs


# name: (configuration, job list, TcCmpJobs parameters)
CASES = {
    # Every kind under dynamic and auto (fixed on the two kinds the fixed tests lack).
    "kinds_dynamic_server": (0, kinds("dynamic", 6000)
                             + [{"input": "all256:3000", "fmt": "zlib"},
                                {"input": "mix:5000", "level": "default"}], {}),
    "kinds_auto_server": (0, kinds("auto", 5000, ("gzip", "raw", "zlib")), {}),
    "kinds_dynamic_bringup": (1, kinds("dynamic", 6000, ("zlib", "gzip", "raw"))
                              + [{"input": "all256:3000", "fmt": "gzip", "level": "default"},
                                 {"input": "mix:5000"}], {}),
    "kinds_auto_bringup": (1, kinds("auto", 5000), {}),
    # Adler-32: 65,521 zero bytes take s2 exactly to the modulus. Length code 284 (lengths
    # 227 to 257) from 499 zero bytes (fixed) and from 248 (dynamic: W literals and one match
    # at distance W, so one distance symbol; longer runs also match at W + 2).
    "zeros_server": (0, [{"input": "zeros:65521", "fmt": "zlib", "huff": "dynamic",
                          "level": "default"},
                         {"input": "zeros:65521", "fmt": "zlib", "huff": "auto"},
                         {"input": "zeros:499", "huff": "fixed",
                          "stream": {"length_symbol": 284}},
                         {"input": "zeros:248", "huff": "dynamic",
                          "stream": {"length_symbol": 284, "dist_codes": 1}}], {}),
    "zeros_bringup": (1, [{"input": "zeros:65521", "fmt": "zlib", "huff": "dynamic"},
                          {"input": "zeros:499", "huff": "fixed",
                           "stream": {"length_symbol": 284}},
                          {"input": "zeros:248", "huff": "dynamic", "level": "default",
                           "stream": {"length_symbol": 284, "dist_codes": 1}}], {}),
    # Distance codes: one symbol other than 0 (a period of 12 bytes, longer than a lane
    # window, so that every match has distance 12), none (literals only).
    "dist_codes_server": (0, [{"input": "period:12:3000", "huff": "dynamic", "fmt": "gzip",
                               "stream": {"dist_codes": 1}},
                              {"input": "literals:1000", "huff": "dynamic", "fmt": "zlib",
                               "stream": {"dist_codes": 0}},
                              {"input": "text:5", "huff": "dynamic",
                               "stream": {"dist_codes": 0}}], {}),
    "dist_codes_bringup": (1, [{"input": "period:12:3000", "huff": "dynamic",
                                "level": "default", "stream": {"dist_codes": 1}},
                               {"input": "literals:1000", "huff": "dynamic", "fmt": "gzip",
                                "stream": {"dist_codes": 0}}], {}),
    # A literal histogram whose unlimited Huffman code is 16 bits deep: the block's codes
    # are limited to 15 (server only: the bring-up token block is too small for it); and
    # one whose code-length code is limited to 7.
    "deep_code_server": (0, [{"input": "deep_code", "huff": "dynamic",
                              "stream": {"deep": True}},
                             {"input": "deep_code", "huff": "auto", "fmt": "zlib",
                              "level": "default",
                              "stream": {"deep": True, "btypes": ["dynamic"]}},
                             {"input": "deep_cl_code", "huff": "dynamic", "fmt": "gzip",
                              "stream": {"deep_cl": True}}], {}),
    # Code lengths spread over 4 to 11 bits in no order: the code-length code's unlimited
    # tree is 9 deep and is limited to 7.
    "deep_cl_code_bringup": (1, [{"input": "deep_cl_code", "huff": "dynamic",
                                  "level": "default", "stream": {"deep_cl": True}}], {}),
    # auto picks each coding: random -> stored, five bytes -> fixed, text -> dynamic; and
    # all three in one stream, block after block.
    "auto_each_server": (0, [{"input": "random:20000", "huff": "auto", "fmt": "gzip",
                              "stream": {"btypes": ["stored", "stored"]}},
                             {"input": "text:5", "huff": "auto",
                              "stream": {"btypes": ["fixed"]}},
                             {"input": "text:4096", "huff": "auto", "fmt": "zlib",
                              "stream": {"btypes": ["dynamic"]}},
                             {"input": "three_codings", "huff": "auto", "fmt": "gzip",
                              "stream": {"btypes": ["dynamic", "stored", "fixed"]}}], {}),
    "auto_each_bringup": (1, [{"input": "three_codings", "huff": "auto",
                               "stream": {"btypes": ["dynamic", "stored", "fixed"]}},
                              {"input": "three_codings:default", "huff": "auto",
                               "fmt": "zlib", "level": "default",
                               "stream": {"btypes": ["dynamic", "stored", "fixed"]}}], {}),
    # Several token blocks in a row, each with its own codes (bring-up: 4K-token blocks; the
    # server's are in the 512 KiB job of the cross).
    "blocks_bringup": (1, [{"input": "mix:40000", "huff": "dynamic", "fmt": "gzip",
                            "stream": {"all": "dynamic"}},
                           {"input": "mix:40000", "huff": "auto", "level": "default"}], {}),
    # Memory timing: the same bytes whatever the latency and back-pressure.
    "backpressure_server": (0, [{"input": "text:5000", "huff": "dynamic", "fmt": "zlib",
                                 "src_offset": 13, "dst_offset": 7},
                                {"input": "mix:3000", "huff": "auto", "dst_offset": 31},
                                {"input": "runs:3000", "huff": "dynamic", "fmt": "gzip",
                                 "level": "default", "src_offset": 61}],
                            {"backpressure": 0.3, "latency": 20}),
    "latency200_server": (0, [{"input": "text:3000", "huff": "dynamic", "level": "default"},
                              {"input": "random:2000", "huff": "auto", "fmt": "zlib"}],
                          {"latency": 200}),
    "backpressure_bringup": (1, [{"input": "text:5000", "huff": "dynamic", "fmt": "gzip",
                                  "src_offset": 5, "dst_offset": 9},
                                 {"input": "all256:3000", "huff": "auto", "src_offset": 15,
                                  "level": "default"}],
                             {"backpressure": 0.4}),
    "latency200_bringup": (1, [{"input": "text:3000", "huff": "auto", "fmt": "zlib"},
                               {"input": "mix:3000", "huff": "dynamic", "level": "default"}],
                           {"latency": 200}),
}


@cmp_huff.xfail_unbuilt
@pytest.mark.parametrize("name", tuple(CASES))
def test_top_compress_dyn(top_build, name):
    config, jobs, extra = CASES[name]
    cmp_huff.run_jobs(top_build, config, jobs, f"cmp_dyn_{name}",
                      seed=121 + list(CASES).index(name), **extra)

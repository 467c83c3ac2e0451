"""Compress jobs this build does not support complete with UNSUPPORTED (doc/descriptors.rst,
descriptor checks; doc/units/segment_scheduler.rst, "This build"), and the queue goes on; a
job asking for all lanes that fits one segment compresses normally. Jobs of more than one
segment are among them while the testbench's statement of the build's limits
(amp_predictor.unsupported) lists them; once it does not, the same jobs must compress.
huff = dynamic and auto are among them while the build does not code them
(cmp_huff.DYNAMIC_BUILT); once it does, the same jobs must compress. Dynamic Huffman coding matched to the model is asked for too
(an expected failure while it is not built)."""

import pytest

import amp_sim
import cmp_huff
from amp_predictor import unsupported
from ampmodel.records import Opcode, make_desc

DYN_CODE = "NONE" if cmp_huff.DYNAMIC_BUILT else "UNSUPPORTED"
SEG_CODE = ("UNSUPPORTED" if unsupported(make_desc(opcode=Opcode.COMPRESS, lanes=2,
                                                   src_len=65537)) else "NONE")


def unsupported_jobs(lanes_max):
    return [
        {"input": "text:1000", "huff": "dynamic", "expect_code": DYN_CODE},
        {"input": "text:1000", "huff": "auto", "fmt": "zlib", "expect_code": DYN_CODE},
        {"input": "text:500", "fmt": "gzip"},
        {"input": "zeros:65537", "lanes": 2, "expect_code": SEG_CODE},
        {"input": "zeros:70000", "lanes": 0, "fmt": "gzip", "expect_code": SEG_CODE},
        {"input": "zeros:524289", "lanes": 1, "expect_code": SEG_CODE},
        {"input": "text:2000", "lanes": lanes_max, "fmt": "zlib", "expect_code": "NONE"},
        {"input": "text:2000", "lanes": 0, "level": "default", "expect_code": "NONE"},
        {"input": "zeros:65536", "lanes": 2, "huff": "stored", "expect_code": "NONE"},
    ]


@pytest.mark.parametrize("config", (0, 1), ids=("cfg0", "cfg1"))
def test_top_compress_unsupported(top_build, config):
    params = {"config": config, "jobs": unsupported_jobs(4 if config == 0 else 2)}
    amp_sim.run(top_build(config), "tc_cmp_jobs", "TcCmpJobs", params, seed=63 + config,
                name=f"cmp_unsupported_cfg{config}")


@cmp_huff.xfail_unbuilt
@pytest.mark.parametrize("config", (0,), ids=("cfg0",))
def test_top_compress_dynamic(top_build, config):
    jobs = [{"input": "text:4096", "huff": "dynamic", "fmt": "zlib", "expect_code": DYN_CODE},
            {"input": "text:4096", "huff": "auto", "fmt": "gzip", "expect_code": DYN_CODE}]
    cmp_huff.run_jobs(top_build, config, jobs, f"cmp_dynamic_cfg{config}", seed=64 + config)

"""Compress jobs at the top level: every format x huff (fixed, stored) x level, lanes = 1, in
both configurations, on small inputs, against the reference model and Python's zlib."""

import pytest

import amp_sim

FORMATS = ("raw", "zlib", "gzip")
HUFFS = ("fixed", "stored")
LEVELS = ("fast", "default")
# Small inputs: empty, one byte, shorter than a lane window, text, a run, a short period
# (every window reads the buckets the windows before it are still writing), random.
SMALL = ("empty", "one", "text:5", "text:700", "zeros:300", "period:3:200", "random:257")


def jobs(fmt, huff, level, inputs=SMALL):
    return [{"input": i, "fmt": fmt, "huff": huff, "level": level} for i in inputs]


@pytest.mark.parametrize("config", (0, 1), ids=("cfg0", "cfg1"))
@pytest.mark.parametrize("level", LEVELS)
@pytest.mark.parametrize("huff", HUFFS)
@pytest.mark.parametrize("fmt", FORMATS)
def test_top_compress(top_build, config, fmt, huff, level):
    params = {"config": config, "jobs": jobs(fmt, huff, level)}
    amp_sim.run(top_build(config), "tc_cmp_jobs", "TcCmpJobs", params, seed=44 + config,
                name=f"cmp_{fmt}_{huff}_{level}_cfg{config}")


@pytest.mark.parametrize("config", (0, 1), ids=("cfg0", "cfg1"))
def test_top_compress_auto_tie(top_build, config):
    """huff=auto on one token block whose fixed and dynamic costs are equal (cmp_inputs
    ``auto_tie``, found with the model's costs): the block is coded fixed (the auto rule of
    doc/compressed_output.rst: fixed when its cost is at most the dynamic cost), checked on
    the model's stream; the block's bytes and size equal the model's. The same input coded
    fixed and dynamic runs beside it."""
    jobs = [{"input": "auto_tie", "fmt": fmt, "huff": "auto", "level": "fast",
             "stream": {"btypes": ["fixed"]}} for fmt in FORMATS]
    jobs += [{"input": "auto_tie", "fmt": "raw", "huff": huff, "level": "fast",
              "stream": {"btypes": [huff]}} for huff in ("fixed", "dynamic")]
    amp_sim.run(top_build(config), "tc_cmp_jobs", "TcCmpJobs", {"config": config, "jobs": jobs},
                seed=461 + config, name=f"cmp_auto_tie_cfg{config}")

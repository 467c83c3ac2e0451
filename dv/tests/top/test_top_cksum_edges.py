"""Checksum corner cases at the top level: Adler-32 sums that reach exactly 65521 before
their reduction, in compress (zlib) and inflate (zlib trailer) jobs, and the multi-segment
checksum combine with a first segment whose Adler-32 first sum is 0 (doc/units/checksum.rst;
the ZLIB specification, section 8.2). Expected values from the reference model; every output
also through Python's zlib (the scoreboards)."""

import os
import sys
import zlib
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
for _d in (REPO / "dv" / "model", REPO / "dv" / "tests" / "cases"):
    if str(_d) not in sys.path:
        sys.path.insert(0, str(_d))

import amp_sim  # noqa: E402
import cmp_inputs  # noqa: E402
import gen_inf_cases  # noqa: E402
from ampmodel.config import get_config  # noqa: E402
from ampmodel.segment import split_segments  # noqa: E402
from test_top_inflate import run_set  # noqa: E402

SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))
CONFIGS = [pytest.param(c, id=f"cfg{c}") for c in (0, 1)]
ADLER_EDGE = "adler_edge:2K"
ADLER_BASE = 65521
# (input spec, prime): the spec's cut is the first segment's length with lanes=2 and that
# prime (checked against the model's split below).
S1_ZERO_JOBS = (("adler_s1_zero:128K:61440", 0), ("adler_s1_zero:128K:65536", 4096))


def adler_edges(data: bytes) -> list:
    """(sum, byte count) where an Adler-32 sum reaches exactly 65521 before reduction."""
    s1, s2, hits = 1, 0, []
    for i, b in enumerate(data):
        s1 += b
        if s1 == ADLER_BASE:
            hits.append(("s1", i + 1))
        s1 %= ADLER_BASE
        s2 += s1
        if s2 == ADLER_BASE:
            hits.append(("s2", i + 1))
        s2 %= ADLER_BASE
    return hits


def test_adler_edge_input():
    """The crafted input really holds the corner cases (checked without the block)."""
    data = cmp_inputs.make_input(ADLER_EDGE, None)
    hits = adler_edges(data)
    kinds = {k for k, _ in hits}
    assert kinds == {"s1", "s2"}, f"sums reaching 65521: {hits}"
    assert ("s1", 288) in hits, f"no first sum of 65521 at a 32-byte beat end: {hits}"
    assert any(k == "s1" and n % 32 for k, n in hits), f"none inside a beat: {hits}"


@pytest.mark.parametrize("config", CONFIGS)
def test_top_adler_edge_compress(top_build, config):
    """zlib compress of the input with stored, fixed and dynamic coding: the record's
    Adler-32 and the trailer against the model and zlib."""
    jobs = [{"input": ADLER_EDGE, "fmt": "zlib", "huff": huff, "level": "fast"}
            for huff in ("stored", "fixed", "dynamic")]
    jobs.append({"input": ADLER_EDGE, "fmt": "zlib", "huff": "auto", "level": "default",
                 "src_offset": 7})
    amp_sim.run(top_build(config), "tc_cmp_jobs", "TcCmpJobs",
                {"config": config, "jobs": jobs}, seed=SEED_OFFSET + 431 + config,
                name=f"adler_edge_compress_cfg{config}")


@pytest.mark.parametrize("config", CONFIGS)
def test_top_adler_edge_inflate(top_build, config):
    """Inflate of zlib streams of the input (Python's zlib at levels 0, 1 and 6): the
    trailer check and the record's Adler-32 against the model."""
    data = cmp_inputs.make_input(ADLER_EDGE, None)
    items = [gen_inf_cases.entry(f"adler_edge_l{level}", "zlib",
                                 gen_inf_cases.zlib_stream(data, level, "default", "zlib"),
                                 data)
             for level in (0, 1, 6)]
    run_set(top_build, config, f"adler_edge_cfg{config}", "mixed",
            seed=SEED_OFFSET + 433 + config, items=items, batch=3)


@pytest.mark.parametrize("fmt", ("zlib", "gzip"))
@pytest.mark.parametrize("config", CONFIGS)
def test_top_cksum_combine_s1_zero(top_build, config, fmt):
    """A two-segment job (lanes=2) whose first segment's Adler-32 first sum is 0: the
    combined checksum in the record and the trailer against the model and zlib."""
    cfg = get_config(config)
    jobs = []
    for spec, prime in S1_ZERO_JOBS:
        data = cmp_inputs.make_input(spec, cfg)
        cut = int(spec.rsplit(":", 1)[1])
        segs = split_segments(len(data), 2, prime, cfg)
        first = segs[1].start if len(segs) > 1 else None
        assert first == cut, f"{spec} prime {prime}: segments {segs}, first ends at {first}"
        assert zlib.adler32(data[:cut]) & 0xFFFF == 0, "the first segment's s1 is not 0"
        jobs.append({"input": spec, "fmt": fmt, "huff": "fixed", "level": "fast",
                     "lanes": 2, "prime": prime})
    amp_sim.run(top_build(config), "tc_cmp_jobs", "TcCmpJobs",
                {"config": config, "jobs": jobs},
                seed=SEED_OFFSET + 435 + 2 * config + (fmt == "gzip"),
                name=f"cksum_combine_s1_zero_{fmt}_cfg{config}")

"""Measured compress figures: 4 KiB latency (lanes=1, fixed and dynamic, 100-cycle memory) on
text, on binary records that use most literal/length bins and on random bytes that use every
literal bin; the rate on the 512 KiB mix; the scoreboards' own failure test."""

import json
import time

import pytest

import amp_sim
import cmp_huff

# The inputs of the 4 KiB latency target that use most literal/length bins, each run in every
# format of BINS_FMTS, with the bins (of 286) that each must use. Binary records: field
# records of thirteen seeds (272 to 274 bins) and the counter-and-run records (274). Random
# bytes with no three-byte string repeated, of thirteen seeds: no match, so 4,096 literal
# tokens, and every literal value with the end-of-block code (257 bins).
RECORD_INPUTS = tuple(f"field_records:4096:{seed}"
                      for seed in (1, 2, 3, 4, 5, 7, 8, 9, 10, 11, 12, 13, 16)) \
    + ("bin_records:4096",)
RECORD_MIN_BINS = 272
RANDOM_INPUTS = tuple(f"literals:4096:{seed}" for seed in range(1, 14))
RANDOM_MIN_BINS = 257
BINS_INPUTS = RECORD_INPUTS + RANDOM_INPUTS
BINS_MIN = dict({spec: RECORD_MIN_BINS for spec in RECORD_INPUTS},
                **{spec: RANDOM_MIN_BINS for spec in RANDOM_INPUTS})
BINS_FMTS = ("raw", "zlib", "gzip")


class TargetMissed(AssertionError):
    """A figure of a run whose answer was checked and right is past its target."""


DYNAMIC_BINS_MISSED = pytest.mark.xfail(
    strict=True, raises=TargetMissed,
    reason="4 KiB dynamic compress of binary records using 272 to 274 literal/length bins "
           "and of random bytes with no match (257 bins): worst 2,956 cycles to the completion "
           "record's last data beat (literals:4096:10, raw), over the 2,400 target; the table "
           "builder's latency grows with the bins used, and random bytes give 4,096 literal "
           "tokens to encode (doc/known_issues.rst)")


def test_top_compress_latency_4k(top_build):
    amp_sim.run(top_build(0), "tc_cmp_latency", "TcCmpLatency", {"config": 0}, seed=81,
                name="cmp_latency_4k_cfg0")


@cmp_huff.xfail_unbuilt
def test_top_compress_latency_4k_dynamic(top_build):
    """The dynamic figure beside the fixed one of the same run. While dynamic coding is not
    built, the job's UNSUPPORTED answer is checked and no figure is written."""
    params = {"config": 0, "huff": "dynamic", "unbuilt": not cmp_huff.DYNAMIC_BUILT}
    amp_sim.run(top_build(0), "tc_cmp_latency", "TcCmpLatency", params, seed=84,
                name="cmp_latency_4k_dynamic_cfg0")
    if not cmp_huff.DYNAMIC_BUILT:
        raise cmp_huff.FeatureMissing("huff=dynamic answered UNSUPPORTED: no figure")


@pytest.mark.parametrize("huff", [
    pytest.param("fixed", id="fixed"),
    pytest.param("dynamic", marks=DYNAMIC_BINS_MISSED, id="dynamic")])
def test_top_compress_latency_4k_bins(top_build, huff):
    """The 4 KiB target on binary records and random bytes (BINS_INPUTS, each using at least
    its BINS_MIN literal/length bins), every input in every format of BINS_FMTS, one job at a
    time on an idle block, all in one simulation. The figure is the worst job's cycles from the
    doorbell write to the completion record's last data beat, naming its input and format. A
    wrong answer fails the simulation (the scoreboards); a right answer whose figure is over
    the target raises TargetMissed."""
    params = {"config": 0, "huff": huff, "inputs": list(BINS_INPUTS), "fmts": list(BINS_FMTS),
              "label": "bins", "min_bins": BINS_MIN}
    start = time.time()
    amp_sim.run(top_build(0), "tc_cmp_latency", "TcCmpLatency", params, seed=85,
                name=f"cmp_latency_4k_bins_{huff}_cfg0")
    figure = f"cmp_4k_{huff}_latency_bins_server"
    path = amp_sim.build_root() / "figures" / f"{figure}.jsonl"
    rows = [json.loads(line) for line in path.read_text().splitlines()] if path.exists() else []
    rows = [r for r in rows if r["time"] >= start]
    if not rows:
        raise AssertionError(f"the run wrote no figure {figure}")
    if not rows[-1]["met"]:
        raise TargetMissed(f"{figure}: {rows[-1]['value']} cycles, over the target of "
                           f"{rows[-1]['target']} ({rows[-1]['note']})")


def test_top_compress_rate_mix512k(top_build):
    amp_sim.run(top_build(0), "tc_cmp_rate", "TcCmpRate", {"config": 0}, seed=82,
                name="cmp_rate_mix512k_cfg0")


def test_top_compress_scoreboards_fail(top_build):
    amp_sim.run(top_build(0), "tc_cmp_sb_check", "TcCmpSbCheck", {"config": 0}, seed=83,
                name="cmp_sb_check_cfg0")

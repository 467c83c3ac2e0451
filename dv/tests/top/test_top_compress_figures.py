"""Measured compress figures: 4 KiB latency (lanes=1, fixed and dynamic, 100-cycle memory) and
the rate on the 512 KiB mix; the scoreboards' own failure test."""

import amp_sim
import cmp_huff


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


def test_top_compress_rate_mix512k(top_build):
    amp_sim.run(top_build(0), "tc_cmp_rate", "TcCmpRate", {"config": 0}, seed=82,
                name="cmp_rate_mix512k_cfg0")


def test_top_compress_scoreboards_fail(top_build):
    amp_sim.run(top_build(0), "tc_cmp_sb_check", "TcCmpSbCheck", {"config": 0}, seed=83,
                name="cmp_sb_check_cfg0")

"""Measured compress figures: 4 KiB latency (lanes=1, fixed, 100-cycle memory) and the rate on
the 512 KiB mix; the scoreboards' own failure test."""

import amp_sim


def test_top_compress_latency_4k(top_build):
    amp_sim.run(top_build(0), "tc_cmp_latency", "TcCmpLatency", {"config": 0}, seed=81,
                name="cmp_latency_4k_cfg0")


def test_top_compress_rate_mix512k(top_build):
    amp_sim.run(top_build(0), "tc_cmp_rate", "TcCmpRate", {"config": 0}, seed=82,
                name="cmp_rate_mix512k_cfg0")


def test_top_compress_scoreboards_fail(top_build):
    amp_sim.run(top_build(0), "tc_cmp_sb_check", "TcCmpSbCheck", {"config": 0}, seed=83,
                name="cmp_sb_check_cfg0")

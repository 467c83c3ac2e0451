"""Stateful decompress at the top level (tc_inf_state.TcInfState): streams of Python's zlib and
of the project's bit writer cut into 1 to 8 jobs at random bytes and at chosen places (a
dynamic block header, a stored block's LEN/NLEN and data, between a length and its distance,
the zlib or gzip header, the trailer), interleaved over queues and lanes and on one queue;
jobs of one stream on both inflate lanes in turn; a corrupt context record and a middle job
with no open stream; the cycles to save and restore a context (figures).

Streams with a dynamic Huffman block and streams with stored and fixed blocks only are run as
separate tests.
"""

import os

import pytest

import amp_sim

# Added to every seed: AMP_SEED_OFFSET=n reruns the same tests on other seeds.
SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))
GROUPS = ("static", "dynamic")


def _cut_params():
    return [pytest.param(config, group, id=f"cfg{config}-{group}")
            for config in (0, 1) for group in GROUPS]


def run(top_build, config: int, name: str, seed: int, **params):
    amp_sim.run(top_build(config), "tc_inf_state", "TcInfState", dict(params, config=config),
                seed=SEED_OFFSET + seed, name=name)


@pytest.mark.parametrize("config,group", _cut_params())
def test_top_inflate_state_cuts(top_build, config, group):
    """Every cut case of the group (bring-up, one lane: those cut on purpose)."""
    run(top_build, config, f"inf_state_cuts_cfg{config}_{group}", 301 + config
        + 2 * GROUPS.index(group), mode="cuts", group=group, streams=4,
        purpose_only=config == 1)


def test_top_inflate_state_one_queue(top_build):
    """Four streams of stored and fixed blocks interleaved on one queue, each with its own
    context record, every job posted at once."""
    run(top_build, 0, "inf_state_one_queue", 311, mode="cuts", group="static", streams=4,
        one_queue=True, together=True)


LANE_STREAMS = {"static": "gzip_l6_fixed_text_purpose",
                "dynamic": "zlib_l6_default_text_random"}


@pytest.mark.parametrize("group", GROUPS)
def test_top_inflate_state_lanes(top_build, group):
    run(top_build, 0, f"inf_state_lanes_{group}", 313 + GROUPS.index(group), mode="lanes",
        stream=LANE_STREAMS[group])


REJECT_STREAMS = {"static": "gzip_l6_fixed_text_purpose",
                  "dynamic": "gzip_l6_default_text_random"}


@pytest.mark.parametrize("config,group", [
    pytest.param(c, g, id=f"cfg{c}-{g}") for c in (0, 1) for g in GROUPS])
def test_top_inflate_state_reject(top_build, config, group):
    run(top_build, config, f"inf_state_reject_cfg{config}_{group}",
        317 + config + 2 * GROUPS.index(group), mode="reject", stream=REJECT_STREAMS[group])


@pytest.mark.parametrize("strategy", ["fixed", "default"])
def test_top_inflate_state_figure(top_build, strategy):
    run(top_build, 0, f"inf_state_figure_{strategy}", 321, mode="figure", latency=200,
        strategy=strategy)

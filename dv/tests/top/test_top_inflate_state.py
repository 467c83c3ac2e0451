"""Stateful decompress at the top level (tc_inf_state.TcInfState): streams of Python's zlib and
of the project's bit writer cut into 1 to 8 jobs at random bytes and at chosen places (a
dynamic block header, a stored block's LEN/NLEN and data, between a length and its distance,
the zlib or gzip header, the trailer), interleaved over queues and lanes and on one queue;
jobs of one stream on both inflate lanes in turn; a corrupt context record and a middle job
with no open stream; the cycles to save and restore a context (a figure)."""

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
for _d in (REPO / "dv" / "model", REPO / "dv" / "tests" / "cases"):
    if str(_d) not in sys.path:
        sys.path.insert(0, str(_d))

import amp_sim  # noqa: E402
import gen_state_cases  # noqa: E402

# Added to every seed: AMP_SEED_OFFSET=n reruns the same tests on other seeds.
SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))
CASE_COUNT = len(gen_state_cases.cut_cases())
# The cut cases in two halves on the server (two tests that run in parallel); on bring-up
# (one lane) the cases with cuts placed on purpose.
SPLITS = {0: ((0, CASE_COUNT // 2), (CASE_COUNT // 2, CASE_COUNT)), 1: ((0, CASE_COUNT),)}


def _cut_params():
    out = []
    for config, ranges in SPLITS.items():
        for i, (lo, hi) in enumerate(ranges):
            out.append(pytest.param(config, lo, hi, id=f"cfg{config}-part{i}"))
    return out


def run(top_build, config: int, name: str, seed: int, **params):
    amp_sim.run(top_build(config), "tc_inf_state", "TcInfState", dict(params, config=config),
                seed=SEED_OFFSET + seed, name=name)


@pytest.mark.parametrize("config,first,last", _cut_params())
def test_top_inflate_state_cuts(top_build, config, first, last):
    run(top_build, config, f"inf_state_cuts_cfg{config}_{first}", 301 + config + first,
        mode="cuts", first=first, last=last, streams=4, purpose_only=config == 1)


def test_top_inflate_state_one_queue(top_build):
    """Four streams interleaved on one queue, each with its own context record, every job
    posted at once."""
    run(top_build, 0, "inf_state_one_queue", 311, mode="cuts", first=0, last=4, streams=4,
        one_queue=True, together=True)


def test_top_inflate_state_lanes(top_build):
    run(top_build, 0, "inf_state_lanes", 313, mode="lanes")


@pytest.mark.parametrize("config", [pytest.param(c, id=f"cfg{c}") for c in (0, 1)])
def test_top_inflate_state_reject(top_build, config):
    run(top_build, config, f"inf_state_reject_cfg{config}", 317 + config, mode="reject")


def test_top_inflate_state_figure(top_build):
    run(top_build, 0, "inf_state_figure", 321, mode="figure", latency=200)

"""Inflate at the top level: Python's zlib at every level and strategy in raw, zlib and gzip
form, the Deflate writers that Debian packages, the fixtures, every gzip header field, overlapping
copies at distances 1 to 15 and copies at distance 32768.

Each stream set is split into the streams with only stored and fixed blocks and those with a
dynamic Huffman block; the latter are expected to fail while dynamic inflate is not built
(doc/units/inflate_lane.rst: such a job completes with UNSUPPORTED) and are marked xfail, not
strict, so that they report as passing once it is.
"""

import os
import sys
from functools import lru_cache
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
for _d in (REPO / "dv" / "model", REPO / "dv" / "tests" / "cases"):
    if str(_d) not in sys.path:
        sys.path.insert(0, str(_d))

import amp_sim  # noqa: E402
import gen_inf_cases  # noqa: E402

# Added to every seed: AMP_SEED_OFFSET=n reruns the same tests on other seeds.
SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))

DYNAMIC_XFAIL = pytest.mark.xfail(
    strict=False, reason="dynamic Huffman inflate is not built: the job completes UNSUPPORTED")


def tools_dir() -> Path:
    return amp_sim.build_root() / "inf_tools"


@lru_cache(maxsize=None)
def stream_set(name: str) -> tuple:
    return tuple(gen_inf_cases.named_set(name, tools_dir()))


def _has(name: str, dynamic: bool) -> bool:
    """Whether a set has streams of the group; a set that cannot be made (a missing writer)
    is collected so that its test fails."""
    try:
        return bool(gen_inf_cases.split(list(stream_set(name)), dynamic))
    except Exception:  # made again, and raised, in the test
        return not dynamic


SETS = ["basic"] + [f"zlib_{s}" for s in gen_inf_cases.STRATEGIES] + [
    "tools", "fixtures", "copies", "headers"]
# The bring-up configuration (one inflate lane, 128-bit AXI) runs a part of the sets.
SETS_CFG1 = ("basic", "zlib_fixed", "zlib_default", "copies", "headers")


def _params():
    out = []
    for config in (0, 1):
        for name in SETS:
            if config == 1 and name not in SETS_CFG1:
                continue
            for group in ("static", "dynamic"):
                dynamic = group == "dynamic"
                if not _has(name, dynamic):
                    continue
                marks = [DYNAMIC_XFAIL] if dynamic else []
                out.append(pytest.param(config, name, group, marks=marks,
                                        id=f"cfg{config}-{name}-{group}"))
    return out


def run_set(top_build, config: int, name: str, group: str, seed: int, **params):
    items = gen_inf_cases.split(list(stream_set(name)), group == "dynamic")
    if not items:
        raise AssertionError(f"stream set {name}: no {group} streams")
    label = f"inf_{name}_{group}_cfg{config}"
    set_file = amp_sim.build_root() / "inf_sets" / f"{label}.json"
    gen_inf_cases.save_set(items, set_file)
    amp_sim.run(top_build(config), "tc_inf_streams", "TcInfStreams",
                dict(params, config=config, set_file=str(set_file)), seed=seed, name=label)


@pytest.mark.parametrize("config,name,group", _params())
def test_top_inflate(top_build, config, name, group):
    seed = SEED_OFFSET + 41 + config + 4 * SETS.index(name) + 2 * (group == "dynamic")
    run_set(top_build, config, name, group, seed=seed, selftest=name == "basic")

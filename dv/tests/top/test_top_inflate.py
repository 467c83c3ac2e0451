"""Inflate at the top level: Python's zlib at every level and strategy in raw, zlib and gzip
form, the Deflate writers that Debian packages, the fixtures, every gzip header field, overlapping
copies at distances 1 to 15 and copies at distance 32768, dynamic blocks of unusual shape from
the project's bit writer, and tables used again across blocks and jobs.

Each stream set is split into the streams with only stored and fixed blocks and those with a
dynamic Huffman block. Where dynamic inflate is not yet complete (DYNAMIC_PENDING below;
doc/known_issues.rst), a job on a dynamic stream may instead answer UNSUPPORTED: that answer
is checked in full (tc_inf_streams.TcInfStreams._unsupported), every other job must match the
model, and the test is then reported as an expected failure naming the jobs. A set that is
not in DYNAMIC_PENDING must match the model on every job.
"""

import json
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

# Stream sets whose dynamic group may still answer UNSUPPORTED (doc/known_issues.rst); the
# perf_<kind> names are those of test_top_inflate_perf. Empty: every dynamic stream of every
# set must be inflated as the model does.
DYNAMIC_PENDING = frozenset()


def tools_dir() -> Path:
    return amp_sim.build_root() / "inf_tools"


@lru_cache(maxsize=None)
def stream_set(name: str) -> tuple:
    return tuple(gen_inf_cases.named_set(name, tools_dir()))


def has_group(name: str, dynamic: bool) -> bool:
    """Whether a set has streams of the group; a set that cannot be made (a missing writer)
    is collected so that its test fails."""
    try:
        return bool(gen_inf_cases.split(list(stream_set(name)), dynamic))
    except Exception:  # made again, and raised, in the test
        return not dynamic


SETS = ["basic"] + [f"zlib_{s}" for s in gen_inf_cases.STRATEGIES] + [
    "tools", "fixtures", "copies", "headers", "dynamic_valid", "table_reuse"]
# The bring-up configuration (one inflate lane, 128-bit AXI) runs a part of the sets.
SETS_CFG1 = ("basic", "zlib_fixed", "zlib_default", "copies", "headers", "dynamic_valid",
             "table_reuse")
# Sets posted one job at a time (each job on the first idle lane, so on lane 0 in turn), in
# their order, static and dynamic streams together (group "mixed").
SERIAL_SETS = ("table_reuse",)


def _params():
    out = []
    for config in (0, 1):
        for name in SETS:
            if config == 1 and name not in SETS_CFG1:
                continue
            groups = ("mixed",) if name in SERIAL_SETS else ("static", "dynamic")
            for group in groups:
                if group != "mixed" and not has_group(name, group == "dynamic"):
                    continue
                out.append(pytest.param(config, name, group, id=f"cfg{config}-{name}-{group}"))
    return out


def run_set(top_build, config: int, name: str, group: str, seed: int, items=None, **params):
    """Run TcInfStreams on one group of a set; an UNSUPPORTED answer on a dynamic stream of a
    DYNAMIC_PENDING set, once checked, makes the test an expected failure."""
    dynamic = group in ("dynamic", "mixed")
    if items is None:
        items = list(stream_set(name))
        if group != "mixed":
            items = gen_inf_cases.split(items, dynamic)
    if not items:
        raise AssertionError(f"stream set {name}: no {group} streams")
    wrong = gen_inf_cases.check_wanted(items)
    if wrong:
        raise AssertionError(f"stream set {name}: cases that miss their target: {wrong[:5]}")
    label = f"inf_{name}_{group}_cfg{config}"
    set_file = amp_sim.build_root() / "inf_sets" / f"{label}.json"
    result_file = set_file.with_suffix(".result.json")
    gen_inf_cases.save_set(items, set_file)
    if result_file.exists():
        result_file.unlink()
    pending = dynamic and name in DYNAMIC_PENDING
    amp_sim.run(top_build(config), "tc_inf_streams", "TcInfStreams",
                dict(params, config=config, set_file=str(set_file), unsupported_ok=pending,
                     result_file=str(result_file)), seed=seed, name=label)
    if not result_file.is_file():
        raise AssertionError(f"{label}: the test wrote no result file {result_file}")
    result = json.loads(result_file.read_text())
    if result["jobs"] != len(items):
        raise AssertionError(f"{label}: {result['jobs']} of {len(items)} streams were run")
    if result["unsupported"]:
        names = result["unsupported"]
        pytest.xfail(f"{len(names)} of {len(items)} streams answered UNSUPPORTED "
                     f"(checked): {', '.join(names[:6])}{' ...' if len(names) > 6 else ''}")


@pytest.mark.parametrize("config,name,group", _params())
def test_top_inflate(top_build, config, name, group):
    seed = SEED_OFFSET + 41 + config + 4 * SETS.index(name) + 2 * (group != "static")
    run_set(top_build, config, name, group, seed=seed, selftest=name == "basic",
            batch=1 if name in SERIAL_SETS else 8)

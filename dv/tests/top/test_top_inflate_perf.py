"""Inflate rate in output bytes a cycle: the same zlib level-6 streams on one lane alone and on
both lanes at once, for the text-and-binary mix (dynamic and fixed blocks) and for
literal-heavy data. A kind whose streams may still answer UNSUPPORTED (DYNAMIC_PENDING of
test_top_inflate) is an expected failure when they do, and has no figure."""

import json
import os

import pytest

import amp_sim
from test_top_inflate import DYNAMIC_PENDING

# Added to every seed: AMP_SEED_OFFSET=n reruns the same tests on other seeds.
SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))
KINDS = ("l6", "l6fixed", "literal")


@pytest.mark.parametrize("kind", KINDS)
@pytest.mark.parametrize("config", [pytest.param(c, id=f"cfg{c}") for c in (0, 1)])
def test_top_inflate_perf(top_build, config, kind):
    label = f"inflate_perf_{kind}_cfg{config}"
    result_file = amp_sim.build_root() / "inf_sets" / f"{label}.result.json"
    result_file.parent.mkdir(parents=True, exist_ok=True)
    if result_file.exists():
        result_file.unlink()
    pending = kind != "l6fixed" and f"perf_{kind}" in DYNAMIC_PENDING
    amp_sim.run(top_build(config), "tc_inf_perf", "TcInfPerf",
                {"config": config, "latency": 200, "wr_latency": 2, "kind": kind,
                 "size": 16384 if config == 0 else 8192, "unsupported_ok": pending,
                 "result_file": str(result_file)},
                seed=SEED_OFFSET + 91 + config + 2 * KINDS.index(kind), name=label)
    result = json.loads(result_file.read_text())
    if result["unsupported"]:
        pytest.xfail(f"{result['unsupported']} answered UNSUPPORTED (checked): no figure")


class TargetMissed(AssertionError):
    """A figure of a run whose answers were checked and right is below its target."""


MIX_MISSED = pytest.mark.xfail(
    strict=True, raises=TargetMissed,
    reason="inflate of zlib level-6 streams of a 16 KiB piece from every 64 KiB of the mix, "
           "both lanes busy, 200-cycle reads: 2.83 output bytes a cycle per lane, under 3; "
           "each job's start-up (read latency, header, table fill) and the record and run "
           "pieces (1.1 and 1.4 bytes a symbol) set the busier lane (doc/known_issues.rst)")
# (mode, piece size): eight 16 KiB pieces, one from each 64 KiB of the mix (make test), and
# the whole mix in eight 64 KiB pieces (make test-long).
MIX_RUNS = (pytest.param("sampled", 16384, marks=MIX_MISSED, id="sampled"),
            pytest.param("whole", 65536, marks=pytest.mark.long, id="whole"))


@pytest.mark.parametrize("mode, size", MIX_RUNS)
def test_top_inflate_perf_mix(top_build, mode, size):
    """The inflate target on streams that cover the whole mix (tc_inf_perf_mix.py), server
    configuration. A wrong answer fails the simulation; a right answer whose figure is under
    the target raises TargetMissed."""
    label = f"inflate_perf_mix_{mode}_cfg0"
    result_file = amp_sim.build_root() / "inf_sets" / f"{label}.result.json"
    result_file.parent.mkdir(parents=True, exist_ok=True)
    if result_file.exists():
        result_file.unlink()
    amp_sim.run(top_build(0), "tc_inf_perf_mix", "TcInfPerfMix",
                {"config": 0, "latency": 200, "wr_latency": 2, "mode": mode, "size": size,
                 "result_file": str(result_file)},
                seed=SEED_OFFSET + (97 if mode == "sampled" else 98), name=label)
    if not result_file.exists():
        raise AssertionError(f"{label}: the run wrote no figure")
    fig = json.loads(result_file.read_text())
    if not fig["met"]:
        raise TargetMissed(f"{label}: {fig['value']} B/cycle per lane, under the target of "
                           f"{fig['target']}")

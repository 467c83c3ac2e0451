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

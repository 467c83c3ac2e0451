"""Inflate under host-memory timing: 100- and 200-cycle and random read latency, and
back-pressure on every AXI channel."""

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
import gen_inf_cases  # noqa: E402

# Added to every seed: AMP_SEED_OFFSET=n reruns the same tests on other seeds.
SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))

TIMING = {
    "lat100": {"latency": 100, "wr_latency": 2},
    "lat200": {"latency": 200},
    "latrand": {"rd_latency_range": [1, 300], "wr_latency": 50},
    "bp30": {"backpressure": 0.3},
    "bp50_lat100": {"backpressure": 0.5, "latency": 100},
}


def _params():
    out = []
    for config in (0, 1):
        for timing in TIMING:
            if config == 1 and timing not in ("lat200", "bp50_lat100"):
                continue
            out.append(pytest.param(config, timing, id=f"cfg{config}-{timing}"))
    return out


@pytest.mark.parametrize("config,timing", _params())
def test_top_inflate_mem(top_build, config, timing):
    items = gen_inf_cases.split(gen_inf_cases.basic_set() + gen_inf_cases.copies_set(), False)
    label = f"inf_mem_{timing}_cfg{config}"
    set_file = amp_sim.build_root() / "inf_sets" / f"{label}.json"
    gen_inf_cases.save_set(items, set_file)
    amp_sim.run(top_build(config), "tc_inf_streams", "TcInfStreams",
                dict(TIMING[timing], config=config, set_file=str(set_file)),
                seed=SEED_OFFSET + 101 + config + 3 * list(TIMING).index(timing), name=label)

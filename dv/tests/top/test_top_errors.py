"""Streams that are not valid: flipped bits, truncations, bad trailers, bad stored lengths,
codes that are not valid, header errors, output over the destination capacity, every
dynamic-header error class (the bit writer's deliberately bad headers) and random faults in
dynamic streams.

Error code, bit offset, counts, checksum and the bytes written come from the reference model;
each job is followed on its queue by a valid job that must complete normally. Every run has
the cycle watchdog (a hang fails) and the destination guard (no byte written past the bytes
produced). Streams with a dynamic Huffman block are a separate group, handled as in
test_top_inflate (an UNSUPPORTED answer, checked, makes an expected failure while the set is
in DYNAMIC_PENDING).
"""

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
for _d in (REPO / "dv" / "model", REPO / "dv" / "tests" / "cases", HERE):
    if str(_d) not in sys.path:
        sys.path.insert(0, str(_d))

import gen_inf_cases  # noqa: E402
from test_top_inflate import run_set, stream_set  # noqa: E402

# Added to every seed: AMP_SEED_OFFSET=n reruns the same tests on other seeds.
SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))

SETS = ("corrupt_bits", "corrupt_fields", "overflow", "dynamic_errors", "dynamic_corrupt")
# The bring-up configuration runs the dynamic sets too (one lane, 128-bit AXI).
SETS_CFG1 = SETS


def _params():
    out = []
    for config in (0, 1):
        for name in SETS:
            if config == 1 and name not in SETS_CFG1:
                continue
            for group in ("static", "dynamic"):
                if not gen_inf_cases.split(list(stream_set(name)), group == "dynamic"):
                    continue
                out.append(pytest.param(config, name, group, id=f"cfg{config}-{name}-{group}"))
    return out


@pytest.mark.parametrize("config,name,group", _params())
def test_top_errors(top_build, config, name, group):
    seed = (SEED_OFFSET + 51 + config + 4 * SETS.index(name) + 2 * (group == "dynamic"))
    run_set(top_build, config, f"{name}", group, seed=seed, follow=True)

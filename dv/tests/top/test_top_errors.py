"""Streams that are not valid: flipped bits, truncations, bad trailers, bad stored lengths,
codes that are not valid, header errors, and output over the destination capacity.

Error code, bit offset, counts, checksum and the bytes written come from the reference model;
each job is followed on its queue by a valid job that must complete normally. Streams in
which the model meets a dynamic Huffman block header (a flipped BTYPE bit) are a separate
group, expected to fail while dynamic inflate is not built.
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
SETS = ("corrupt_bits", "corrupt_fields", "overflow")


@lru_cache(maxsize=None)
def stream_set(name: str) -> tuple:
    return tuple(gen_inf_cases.named_set(name, amp_sim.build_root() / "inf_tools"))


def _params():
    out = []
    for config in (0, 1):
        for name in SETS:
            for group in ("static", "dynamic"):
                dynamic = group == "dynamic"
                if not gen_inf_cases.split(list(stream_set(name)), dynamic):
                    continue
                marks = [DYNAMIC_XFAIL] if dynamic else []
                out.append(pytest.param(config, name, group, marks=marks,
                                        id=f"cfg{config}-{name}-{group}"))
    return out


@pytest.mark.parametrize("config,name,group", _params())
def test_top_errors(top_build, config, name, group):
    items = gen_inf_cases.split(list(stream_set(name)), group == "dynamic")
    label = f"err_{name}_{group}_cfg{config}"
    set_file = amp_sim.build_root() / "inf_sets" / f"{label}.json"
    gen_inf_cases.save_set(items, set_file)
    amp_sim.run(top_build(config), "tc_inf_streams", "TcInfStreams",
                {"config": config, "set_file": str(set_file), "follow": True},
                seed=SEED_OFFSET + 51 + config + 4 * SETS.index(name)
                + 2 * (group == "dynamic"), name=label)

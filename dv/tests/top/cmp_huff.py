"""Shared by the top-level tests of dynamic and auto Huffman coding: whether this build codes
them, and one call that runs a list of compress jobs in one simulation.

Whether the build codes huff = dynamic and auto is read from the testbench's statement of the
build's limits (``amp_predictor.unsupported``), which ``test_top_compress_unsupported`` checks
against the block. While the build answers UNSUPPORTED, a test of these jobs still runs them,
and its scoreboards check that answer (status, error code, counts) and every fixed or stored
job of the list against the model; it then fails with ``FeatureMissing``, which its xfail
mark expects. Any other failure (a wrong answer, a time-out) is a real failure. Once the build
codes them, the same tests check every output against the model and Python's zlib.
"""

import sys

import pytest

import amp_sim

for _d in (amp_sim.TB_DIR, amp_sim.MODEL_DIR, amp_sim.CASES_DIR):
    if str(_d) not in sys.path:
        sys.path.insert(0, str(_d))

from amp_predictor import unsupported  # noqa: E402
from ampmodel.records import Huff, Opcode, make_desc  # noqa: E402

DYNAMIC_BUILT = not any(
    unsupported(make_desc(opcode=Opcode.COMPRESS, huff=h, lanes=1, src_len=4096))
    for h in (Huff.DYNAMIC, Huff.AUTO))


class FeatureMissing(AssertionError):
    """The jobs ran and were checked, but the build does not code huff = dynamic or auto."""


xfail_unbuilt = pytest.mark.xfail(
    not DYNAMIC_BUILT, raises=FeatureMissing, strict=True,
    reason="huff = dynamic and auto are not built: those jobs complete with UNSUPPORTED "
           "(doc/known_issues.rst)")


def uses_dynamic(jobs) -> bool:
    return any(job.get("huff", "fixed") in ("dynamic", "auto") for job in jobs)


def run_jobs(top_build, config: int, jobs: list, name: str, seed: int, **extra):
    """Run ``jobs`` (TcCmpJobs specs) in one simulation of the configuration; ``extra``
    holds TcCmpJobs parameters (memory timing, queues)."""
    params = dict(extra, config=config, jobs=jobs)
    amp_sim.run(top_build(config), "tc_cmp_jobs", "TcCmpJobs", params, seed=seed,
                name=name)
    if uses_dynamic(jobs) and not DYNAMIC_BUILT:
        raise FeatureMissing(f"{name}: ran and checked with the dynamic and auto jobs "
                             f"answered UNSUPPORTED, as this build specifies")

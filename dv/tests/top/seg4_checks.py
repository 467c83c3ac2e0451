"""Shared by the four-lane tests (test_top_seg4_*.py): one call that runs TcSeg4Jobs and the
check that a multi-segment job writes nothing past its produced bytes.

The destination rule of those tests is the one the four-lane work asks for: nothing written
outside ``[dst, dst + cap)`` (the data scoreboard and TcSeg4Jobs fail on that in every case),
and nothing written at or past ``dst + produced``. Segment output is held on chip
(doc/units/segment_scheduler.rst, "Output hold"): a later segment's bytes wait in its lane's
hold and are written once, at their final address, when the sizes before them are known; only
a segment whose output outgrows the hold is staged in the destination and moved, and its
staged copy stays past produced (doc/descriptors.rst says software must not expect the space
past produced untouched).

``STAGED_IN_DST`` states the placement: false with the output hold. While it was true (the
placement before the hold staged every later segment), the tests of jobs whose segments all
fit on chip ran with ``xfail_staged``: every other check had to pass, and the test then failed
with ``WrotePastProduced``. With it false the same tests must pass. Tests whose later segments
overflow the storage (incompressible data) do not make this check: their staged bytes are part
of the scheme.
"""

import json

import pytest

import amp_sim

STAGED_IN_DST = False


class WrotePastProduced(AssertionError):
    """Every check of the run passed, but a multi-segment job wrote past its produced bytes."""


xfail_staged = pytest.mark.xfail(
    STAGED_IN_DST, raises=WrotePastProduced, strict=True,
    reason="segments after the first are staged in the destination and moved, so a "
           "multi-segment job leaves bytes past produced (doc/known_issues.rst)")


def run_jobs(top_build, config: int, params: dict, seed: int, name: str,
             past_check: bool = True) -> dict:
    """Runs TcSeg4Jobs with ``params`` and returns its summary (also kept as
    $AMP_BUILD/summaries/NAME.json: each job's record counts, cycles and highest byte
    written); with ``past_check`` raises WrotePastProduced, after everything else passed,
    when a job of several segments wrote past its produced bytes."""
    folder = amp_sim.build_root() / "summaries"
    folder.mkdir(parents=True, exist_ok=True)
    summary = folder / f"{name}.json"
    if summary.exists():
        summary.unlink()
    amp_sim.run(top_build(config), "tc_seg4_jobs", "TcSeg4Jobs",
                dict(params, config=config, summary=str(summary)), seed=seed, name=name)
    if not summary.is_file():
        raise AssertionError(f"{name}: the test passed but wrote no summary {summary}")
    result = json.loads(summary.read_text())
    past = [f"{row['name']} ({row['segments']} segments) wrote {row['past_produced']} bytes "
            f"past its {row['produced']} produced (highest byte {row['highest_written']} of "
            f"cap {row['dst_cap']})"
            for row in result["jobs"] if row["segments"] > 1 and row["past_produced"]]
    if past_check and past:
        raise WrotePastProduced(f"{name}: " + "; ".join(past))
    return result

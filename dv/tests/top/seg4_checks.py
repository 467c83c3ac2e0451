"""Shared by the four-lane tests (test_top_seg4_*.py): one call that runs TcSeg4Jobs and the
check that a multi-segment job writes nothing past its produced bytes.

The destination rule of those tests is the one the four-lane work asks for: nothing written
outside ``[dst, dst + cap)`` (the data scoreboard and TcSeg4Jobs fail on that in every case),
and nothing written at or past ``dst + produced``. The second holds for a job of one segment
in this release (TcSeg4Jobs fails on it), but not for a job of several: the placement of this
release stages every segment after the first in the destination at its staging base and moves
it into place (doc/units/segment_scheduler.rst, "Output placement"; doc/descriptors.rst says
software must not expect the space past produced untouched), so the staged copies stay past
produced. Held on chip, segment output that fits the lane's storage is written once, at its
final address; only what does not fit is staged.

``STAGED_IN_DST`` states this release's placement. While it is true, a test of a job whose
segments all fit the on-chip storage runs with ``xfail_staged``: every other check of the run
must pass, and the test then fails with ``WrotePastProduced`` (its expected failure) when the
guard saw writes past produced. Once segment output is held on chip it is set to false and the
same tests must pass; a test that passes while it is still true fails (strict), so the mark
never outlives the placement. Tests whose later segments overflow the storage (incompressible
data) do not make this check: their staged bytes are part of the scheme.
"""

import json

import pytest

import amp_sim

STAGED_IN_DST = True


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

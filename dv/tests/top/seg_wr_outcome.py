"""Runs one simulation of a multi-segment job ended by a destination write error and raises
what it found: the simulation's own failure (every check but the record's checksum), else,
where the case compares it, a ChecksumAfterWriteError when the record's checksum alone
differs from the source's, which the simulation writes to its result file (key "checksum")
instead of failing on it."""

import json

import pytest

import amp_sim


class ChecksumAfterWriteError(AssertionError):
    """Every check of the run passed but the record's checksum, which the case compares with
    the source's (dv/tb/amp_partial.py)."""


def run_case(top_build, config: int, module: str, testcase: str, params: dict, seed: int,
             name: str, checksum: bool = True):
    """With ``checksum`` False the record's checksum is not compared: the completion record
    does not specify it after an error (doc/descriptors.rst); the simulation must still write
    its entry."""
    result = amp_sim.result_file("seg_wr_err", name)
    amp_sim.run(top_build(config), module, testcase,
                dict(params, config=config, result_file=str(result)), seed=seed, name=name)
    if not result.is_file():
        raise AssertionError(f"{name}: the simulation passed but wrote no {result}")
    found = json.loads(result.read_text())
    if "checksum" not in found:
        raise AssertionError(f"{name}: {result} has no checksum entry: {found}")
    if checksum and found["checksum"]:
        raise ChecksumAfterWriteError(f"{name}: {found['checksum']} (every other field, the "
                                      f"bytes before the failed burst and the next job as "
                                      f"expected; {found})")


def case_param(case: tuple, xfail_checksum: dict):
    """pytest.param of a case tuple whose item 0 is its id, marked as a strict expected
    ChecksumAfterWriteError when ``xfail_checksum`` (id to reason) names it."""
    marks = []
    if case[0] in xfail_checksum:
        marks.append(pytest.mark.xfail(strict=True, raises=ChecksumAfterWriteError,
                                       reason=xfail_checksum[case[0]]))
    return pytest.param(*case, marks=marks, id=case[0])

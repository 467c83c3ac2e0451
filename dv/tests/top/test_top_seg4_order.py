"""Multi-segment compress jobs in a row (doc/units/segment_scheduler.rst, "Job layer" and
"Scheduler function"): two four-lane jobs back to back, a stored multi-segment job with jobs of
every coding behind it, and a dynamic multi-segment job with stored jobs behind it.

Written from the specification and the segment scheduler's page, not from the RTL. All jobs
of a test are posted at once, so that those behind a multi-segment job wait in dispatch order
while it runs (the cycle watchdog catches a lane that hangs). Every output is compared byte for
byte with the model and inflated by Python's zlib, every write lies in [dst, dst + cap), and
nothing reaches a job's buffer after its record; the two compressible jobs back to back also
get the produced-bytes bound of seg4_checks.py.
"""

import pytest

import seg4_checks
from seg4_checks import xfail_staged


@xfail_staged
def test_top_seg4_back_to_back(top_build):
    """Two four-lane jobs of 256 KiB on one queue, posted together (the second waits at the
    intake, or with a job table of two entries starts while the first one's tail runs): the
    first half of the mix (dynamic, prime 8K, gzip), then the second half (auto, prime 32K,
    zlib); the two jobs' rate from the first doorbell to the last record as a figure."""
    jobs = [{"name": "first", "input": "slice=0+262144", "lanes": 4, "prime": 8192,
             "huff": "dynamic", "fmt": "gzip", "min_segments": 4},
            {"name": "second", "input": "slice=262144+262144", "lanes": 4, "prime": 32768,
             "huff": "auto", "fmt": "zlib", "min_segments": 4}]
    params = {"jobs": jobs, "mode": "together", "memory": "bench",
              "aggregate": "seg4_two_jobs_256k_rate"}
    seg4_checks.run_jobs(top_build, 0, params, seed=1731, name="seg4_back_to_back_cfg0")


def behind(codings: tuple, queues: int) -> list:
    """Jobs behind the first: ``huff`` or ``huff@lanes`` (a multi-segment job of text, 4 KiB
    more than the least that gives ``lanes`` segments, prime 1K), the small ones 3 to 10 KiB
    of text on one lane; alternately on the test's queues."""
    jobs = []
    for i, coding in enumerate(codings):
        huff, _, lanes = coding.partition("@")
        lanes = int(lanes or 1)
        size = f"{64 * (lanes - 1) + 4}K" if lanes > 1 else f"{3 + i}K"
        jobs.append({"name": f"behind{i}_{huff}_l{lanes}", "input": f"text:{size}",
                     "huff": huff, "lanes": lanes, "prime": 1024 if lanes > 1 else 0,
                     "fmt": ("raw", "zlib", "gzip")[i % 3],
                     "level": "default" if i % 2 else "fast", "queue": (i + 1) % queues,
                     "min_segments": lanes})
    return jobs


EVERY_CODING = ("stored", "fixed", "dynamic", "auto", "stored@2", "dynamic@4", "auto@2",
                "fixed@3")
# (the first job, the codings behind it); the huff=stored case is marked long (make test-long):
# make test runs the auto one, whose blocks are stored too, and test_top_segments.py runs
# huff=stored multi-segment jobs with jobs behind them.
ORDER_CASES = [
    pytest.param({"input": "random:256K", "huff": "auto", "stream": {"all": "stored"}},
                 EVERY_CODING, id="auto_random_then_every"),
    pytest.param({"input": "random:256K", "huff": "stored"}, EVERY_CODING,
                 marks=pytest.mark.long, id="stored_random_then_every"),
    pytest.param({"input": "mix:262144", "huff": "dynamic"}, ("stored", "stored@4", "stored"),
                 id="dynamic_then_stored"),
]


@pytest.mark.parametrize("first,codings", ORDER_CASES)
def test_top_seg4_jobs_behind(top_build, request, first, codings):
    """A four-lane job (prime 8K, gzip) with jobs of the named codings posted behind it at once
    on two queues: a stored job (huff=stored, or huff=auto on random bytes, whose blocks the
    model codes stored) with jobs of every coding behind it, one and several segments, and the
    reverse order, a dynamic job with stored jobs behind it. Every job completes with the
    model's output."""
    jobs = [dict(first, name="first", lanes=4, prime=8192, fmt="gzip", queue=0,
                 min_segments=4)]
    jobs += behind(codings, 2)
    params = {"jobs": jobs, "mode": "together", "memory": "bench", "queues": 2}
    case = request.node.callspec.id
    seg4_checks.run_jobs(top_build, 0, params, seed=1741 + len(case),
                         name=f"seg4_behind_{case}_cfg0",
                         past_check=False)
